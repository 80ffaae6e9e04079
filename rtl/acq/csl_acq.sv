// Acquisition unit. Jobs from a 16-entry queue are run one at a time: the
// code is written into a local buffer, a snapshot of the input resampled to
// two samples per code unit is captured if asked, and 512 correlators search
// the snapshot bin by bin for the strongest code phase. The result is posted
// to the window and can start a tracking channel through the start command.
module csl_acq
  import csl_pkg::*;
  import csl_acq_pkg::*;
#(
    // Correlators and noncoherent sums, reduced only to lay the unit out whole
    parameter int unsigned HYPS = CSL_ACQ_HYPS
) (
    input logic clk,
    input logic rst_n,

    // Conditioned samples
    input logic             front_acq_valid,
    input csl_cond_sample_t front_acq_sample,

    // Block handed to tracking
    input logic                         front_acq_block_valid,
    input logic [CSL_BLOCK_INDEX_W-1:0] front_acq_block_index,

    // Code SRAM reads
    output logic                       acq_track_code_req,
    output logic [CSL_CODE_ADDR_W-1:0] acq_track_code_addr,
    input  logic                       track_acq_code_done,
    input  logic [CSL_CODE_DATA_W-1:0] track_acq_code_rdata,

    // Handover start command
    output logic        acq_track_cmd_valid,
    output csl_cmd_t    acq_track_cmd,
    input  logic        track_acq_cmd_done,
    input  csl_result_e track_acq_cmd_result,

    // Register window
    input  logic         host_acq_win_valid,
    input  csl_win_req_t host_acq_win_req,
    output logic         acq_host_win_done,
    output csl_win_rsp_t acq_host_win_rsp,

    output logic acq_host_done
);

  // Window and queue
  logic                                          regs_queue_push;
  csl_acq_job_t                                  regs_queue_job;
  logic                                          regs_ctrl_abort;
  csl_acq_template_t                             regs_post_template;
  logic              [CSL_ACQ_QUEUE_COUNT_W-1:0] queue_count;
  logic                                          ctrl_queue_pop;
  logic                                          ctrl_queue_flush;
  csl_acq_job_t                                  queue_ctrl_job;
  logic                                          ctrl_regs_busy;
  logic                                          ctrl_regs_capture;
  logic                                          ctrl_regs_aborting;
  logic              [   CSL_ACQ_SNAP_LEN_W-1:0] ctrl_regs_snap_len;
  logic                                          ctrl_regs_post;
  csl_acq_result_t                               ctrl_regs_result;
  logic                                          regs_ctrl_result_room;

  // Job steps
  csl_acq_job_t                                  ctrl_job;
  logic                                          ctrl_stop;
  logic                                          ctrl_clear;
  logic                                          ctrl_fill_start;
  logic                                          fill_ctrl_done;
  logic                                          fill_code_write;
  logic              [  CSL_ACQ_CODE_ADDR_W-1:0] fill_code_addr;
  logic              [  CSL_ACQ_CODE_WORD_W-1:0] fill_code_wdata;
  logic                                          ctrl_capture_start;
  logic              [           CSL_RATE_W-1:0] ctrl_capture_step;
  logic                                          capture_ctrl_done;
  logic              [   CSL_SAMPLE_COUNT_W-1:0] capture_ctrl_start_count;
  logic              [   CSL_ACQ_SNAP_LEN_W-1:0] capture_ctrl_length;
  logic                                          capture_snap_write;
  logic              [  CSL_ACQ_SNAP_ADDR_W-1:0] capture_snap_addr;
  logic              [  CSL_ACQ_SNAP_WORD_W-1:0] capture_snap_wdata;

  // Search
  logic                                          ctrl_read_start;
  logic              [      CSL_ACQ_ENTRY_W-1:0] ctrl_read_entry;
  logic              [        CSL_ACQ_LEN_W-1:0] ctrl_entries;
  logic              [          CSL_ACQ_LEN_W:0] ctrl_period;
  logic                                          read_advance;
  logic                                          read_ready;
  logic                                          read_bit;
  logic                                          read_code_en;
  logic              [  CSL_ACQ_CODE_ADDR_W-1:0] read_code_addr;
  logic              [  CSL_ACQ_CODE_WORD_W-1:0] code_rdata;
  logic                                          ctrl_corr_prefill;
  logic                                          corr_ctrl_prefilled;
  logic                                          corr_ctrl_pass_end;
  logic                                          ctrl_feed_start;
  logic              [           CSL_FREQ_W-1:0] ctrl_feed_freq;
  logic              [        CSL_ACQ_HYP_W-1:0] ctrl_feed_base;
  logic              [        CSL_ACQ_BIN_W-1:0] ctrl_feed_bin;
  logic                                          ctrl_feed_next_from_first;
  logic                                          ctrl_feed_job_last;
  logic                                          feed_ctrl_issued;
  logic                                          feed_snap_en;
  logic              [  CSL_ACQ_SNAP_ADDR_W-1:0] feed_snap_addr;
  logic              [  CSL_ACQ_SNAP_WORD_W-1:0] snap_rdata;
  csl_acq_tag_t                                  feed_corr_tag;
  logic signed       [       CSL_ACQ_WIPE_W-1:0] feed_corr_wipe_i;
  logic signed       [       CSL_ACQ_WIPE_W-1:0] feed_corr_wipe_q;
  csl_acq_drain_t                                corr_power_drain;
  logic                                          power_ctrl_saturated;
  csl_acq_cell_t                                 power_detect_cell;

  // Detection and handover
  logic                                          detect_ctrl_done;
  csl_acq_peak_t     [        CSL_ACQ_PEAKS-1:0] detect_ctrl_peaks;
  logic              [      CSL_ACQ_FLOOR_W-1:0] detect_ctrl_floor;
  logic                                          ctrl_post_start;
  logic              [   CSL_SAMPLE_COUNT_W-1:0] ctrl_post_snap_start;
  logic                                          post_ctrl_done;
  logic                                          post_ctrl_detected;
  csl_acq_ho_e                                   post_ctrl_handover;
  logic              [    CSL_BLOCK_INDEX_W-1:0] post_ctrl_block;
  logic              [           CSL_CHIP_W-1:0] post_ctrl_chip;
  logic              [           CSL_FRAC_W-1:0] post_ctrl_frac;
  logic              [    CSL_BLOCK_INDEX_W-1:0] front_block;

  // Block handed to tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_block <= '0;
    end else if (front_acq_block_valid) begin
      front_block <= front_acq_block_index;
    end
  end

  csl_acq_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_acq_win_valid(host_acq_win_valid),
      .host_acq_win_req  (host_acq_win_req),
      .acq_host_win_done (acq_host_win_done),
      .acq_host_win_rsp  (acq_host_win_rsp),
      .regs_queue_push   (regs_queue_push),
      .regs_queue_job    (regs_queue_job),
      .regs_ctrl_abort   (regs_ctrl_abort),
      .regs_post_template(regs_post_template),
      .queue_regs_count  (queue_count),
      .ctrl_regs_busy    (ctrl_regs_busy),
      .ctrl_regs_capture (ctrl_regs_capture),
      .ctrl_regs_aborting(ctrl_regs_aborting),
      .ctrl_regs_snap_len(ctrl_regs_snap_len),
      .ctrl_regs_post       (ctrl_regs_post),
      .ctrl_regs_result     (ctrl_regs_result),
      .regs_ctrl_result_room(regs_ctrl_result_room)
  );

  csl_acq_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_queue_push (regs_queue_push),
      .regs_queue_job  (regs_queue_job),
      .ctrl_queue_flush(ctrl_queue_flush),
      .ctrl_queue_pop  (ctrl_queue_pop),
      .queue_ctrl_job  (queue_ctrl_job),
      .queue_count     (queue_count)
  );

  csl_acq_ctrl u_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .queue_count              (queue_count),
      .ctrl_queue_pop           (ctrl_queue_pop),
      .ctrl_queue_flush         (ctrl_queue_flush),
      .queue_ctrl_job           (queue_ctrl_job),
      .regs_ctrl_abort          (regs_ctrl_abort),
      .ctrl_regs_busy           (ctrl_regs_busy),
      .ctrl_regs_capture        (ctrl_regs_capture),
      .ctrl_regs_aborting       (ctrl_regs_aborting),
      .ctrl_regs_snap_len       (ctrl_regs_snap_len),
      .ctrl_regs_post           (ctrl_regs_post),
      .ctrl_regs_result         (ctrl_regs_result),
      .regs_ctrl_result_room    (regs_ctrl_result_room),
      .ctrl_job                 (ctrl_job),
      .ctrl_fill_start          (ctrl_fill_start),
      .fill_ctrl_done           (fill_ctrl_done),
      .fill_code_pending        (acq_track_code_req),
      .ctrl_capture_start       (ctrl_capture_start),
      .ctrl_capture_step        (ctrl_capture_step),
      .capture_ctrl_done        (capture_ctrl_done),
      .capture_ctrl_start_count (capture_ctrl_start_count),
      .capture_ctrl_length      (capture_ctrl_length),
      .ctrl_read_start          (ctrl_read_start),
      .ctrl_read_entry          (ctrl_read_entry),
      .ctrl_entries             (ctrl_entries),
      .ctrl_period              (ctrl_period),
      .read_ready               (read_ready),
      .ctrl_corr_prefill        (ctrl_corr_prefill),
      .corr_ctrl_prefilled      (corr_ctrl_prefilled),
      .corr_ctrl_pass_end       (corr_ctrl_pass_end),
      .ctrl_feed_start          (ctrl_feed_start),
      .ctrl_feed_freq           (ctrl_feed_freq),
      .ctrl_feed_base           (ctrl_feed_base),
      .ctrl_feed_bin            (ctrl_feed_bin),
      .ctrl_feed_next_from_first(ctrl_feed_next_from_first),
      .ctrl_feed_job_last       (ctrl_feed_job_last),
      .feed_ctrl_issued         (feed_ctrl_issued),
      .feed_ctrl_zero           (feed_corr_tag.valid && feed_corr_tag.zero),
      .ctrl_stop                (ctrl_stop),
      .ctrl_clear               (ctrl_clear),
      .power_ctrl_saturated     (power_ctrl_saturated),
      .detect_ctrl_done         (detect_ctrl_done),
      .detect_ctrl_peaks        (detect_ctrl_peaks),
      .detect_ctrl_floor        (detect_ctrl_floor),
      .ctrl_post_start          (ctrl_post_start),
      .ctrl_post_snap_start     (ctrl_post_snap_start),
      .post_ctrl_done           (post_ctrl_done),
      .post_ctrl_detected       (post_ctrl_detected),
      .post_ctrl_handover       (post_ctrl_handover),
      .post_ctrl_block          (post_ctrl_block),
      .post_ctrl_chip           (post_ctrl_chip),
      .post_ctrl_frac           (post_ctrl_frac),
      .post_command_pending     (acq_track_cmd_valid)
  );

  csl_acq_fill u_fill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_fill_start     (ctrl_fill_start),
      .ctrl_fill_stop      (ctrl_stop),
      .ctrl_fill_job       (ctrl_job),
      .acq_track_code_req  (acq_track_code_req),
      .acq_track_code_addr (acq_track_code_addr),
      .track_acq_code_done (track_acq_code_done),
      .track_acq_code_rdata(track_acq_code_rdata),
      .fill_code_write     (fill_code_write),
      .fill_code_addr      (fill_code_addr),
      .fill_code_wdata     (fill_code_wdata),
      .fill_ctrl_done      (fill_ctrl_done)
  );

  csl_acq_capture u_capture (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .front_acq_valid         (front_acq_valid),
      .front_acq_sample        (front_acq_sample),
      .ctrl_capture_start      (ctrl_capture_start),
      .ctrl_capture_stop       (ctrl_stop),
      .ctrl_capture_step       (ctrl_capture_step),
      .ctrl_capture_thresh     (ctrl_job.thresh),
      .ctrl_capture_period     (ctrl_period),
      .ctrl_capture_coherent   (ctrl_job.coherent),
      .ctrl_capture_noncoherent(ctrl_job.noncoherent),
      .capture_snap_write      (capture_snap_write),
      .capture_snap_addr       (capture_snap_addr),
      .capture_snap_wdata      (capture_snap_wdata),
      .capture_ctrl_done       (capture_ctrl_done),
      .capture_ctrl_start_count(capture_ctrl_start_count),
      .capture_ctrl_length     (capture_ctrl_length)
  );

  // Snapshot, written by the capture and read by the search, never both
  csl_sram_1p #(
      .WORDS(CSL_ACQ_SNAP_WORDS),
      .WIDTH(CSL_ACQ_SNAP_WORD_W)
  ) u_snapshot (
      .clk  (clk),
      .en   (capture_snap_write || feed_snap_en),
      .write(capture_snap_write),
      .addr (capture_snap_write ? capture_snap_addr : feed_snap_addr),
      .wdata(capture_snap_wdata),
      .rdata(snap_rdata)
  );

  // Code buffer, written by the fill and read by the search, never both
  csl_sram_1p #(
      .WORDS(CSL_ACQ_CODE_WORDS),
      .WIDTH(CSL_ACQ_CODE_WORD_W)
  ) u_code_buffer (
      .clk  (clk),
      .en   (fill_code_write || read_code_en),
      .write(fill_code_write),
      .addr (fill_code_write ? fill_code_addr : read_code_addr),
      .wdata(fill_code_wdata),
      .rdata(code_rdata)
  );

  csl_acq_code_read u_code_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_read_start  (ctrl_read_start),
      .ctrl_read_entry  (ctrl_read_entry),
      .ctrl_read_entries(ctrl_entries),
      .read_advance     (read_advance),
      .read_ready       (read_ready),
      .read_bit         (read_bit),
      .read_code_en     (read_code_en),
      .read_code_addr   (read_code_addr),
      .code_read_rdata  (code_rdata)
  );

  csl_acq_feed u_feed (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_feed_start          (ctrl_feed_start),
      .ctrl_feed_stop           (ctrl_stop),
      .ctrl_feed_period         (ctrl_period),
      .ctrl_feed_coherent       (ctrl_job.coherent),
      .ctrl_feed_noncoherent    (ctrl_job.noncoherent),
      .ctrl_feed_freq           (ctrl_feed_freq),
      .ctrl_feed_base           (ctrl_feed_base),
      .ctrl_feed_bin            (ctrl_feed_bin),
      .ctrl_feed_next_from_first(ctrl_feed_next_from_first),
      .ctrl_feed_job_last       (ctrl_feed_job_last),
      .ctrl_feed_snap_len       (ctrl_regs_snap_len),
      .feed_ctrl_issued         (feed_ctrl_issued),
      .feed_snap_en             (feed_snap_en),
      .feed_snap_addr           (feed_snap_addr),
      .snap_feed_rdata          (snap_rdata),
      .feed_corr_tag            (feed_corr_tag),
      .feed_corr_wipe_i         (feed_corr_wipe_i),
      .feed_corr_wipe_q         (feed_corr_wipe_q)
  );

  csl_acq_corr #(
      .HYPS(HYPS)
  ) u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .feed_corr_tag      (feed_corr_tag),
      .feed_corr_wipe_i   (feed_corr_wipe_i),
      .feed_corr_wipe_q   (feed_corr_wipe_q),
      .read_advance       (read_advance),
      .read_ready         (read_ready),
      .read_bit           (read_bit),
      .ctrl_corr_prefill  (ctrl_corr_prefill),
      .ctrl_corr_stop     (ctrl_stop),
      .corr_ctrl_prefilled(corr_ctrl_prefilled),
      .corr_ctrl_pass_end (corr_ctrl_pass_end),
      .corr_power_drain   (corr_power_drain)
  );

  csl_acq_power #(
      .HYPS(HYPS)
  ) u_power (
      .clk                 (clk),
      .rst_n               (rst_n),
      .corr_power_drain    (corr_power_drain),
      .ctrl_power_shift    (ctrl_job.shift),
      .ctrl_power_period   (ctrl_period),
      .ctrl_power_clear    (ctrl_clear),
      .power_ctrl_saturated(power_ctrl_saturated),
      .power_detect_cell   (power_detect_cell)
  );

  csl_acq_detect u_detect (
      .clk                  (clk),
      .rst_n                (rst_n),
      .power_detect_cell    (power_detect_cell),
      .ctrl_detect_clear    (ctrl_clear),
      .ctrl_detect_period   (ctrl_period),
      .ctrl_detect_sep_hyps (ctrl_job.sep_hyps),
      .ctrl_detect_sep_bins (ctrl_job.sep_bins),
      .detect_ctrl_peaks(detect_ctrl_peaks),
      .detect_ctrl_floor(detect_ctrl_floor),
      .detect_ctrl_done (detect_ctrl_done)
  );

  csl_acq_post u_post (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_post_start     (ctrl_post_start),
      .ctrl_post_stop      (ctrl_stop),
      .ctrl_post_job       (ctrl_job),
      .regs_post_template  (regs_post_template),
      .detect_post_peak    (detect_ctrl_peaks[0]),
      .detect_post_floor   (detect_ctrl_floor),
      .ctrl_post_snap_start(ctrl_post_snap_start),
      .ctrl_post_block     (front_block),
      .acq_track_cmd_valid (acq_track_cmd_valid),
      .acq_track_cmd       (acq_track_cmd),
      .track_acq_cmd_done  (track_acq_cmd_done),
      .track_acq_cmd_result(track_acq_cmd_result),
      .post_ctrl_done      (post_ctrl_done),
      .post_ctrl_detected  (post_ctrl_detected),
      .post_ctrl_handover  (post_ctrl_handover),
      .post_ctrl_block     (post_ctrl_block),
      .post_ctrl_chip      (post_ctrl_chip),
      .post_ctrl_frac      (post_ctrl_frac)
  );

  // The done pulse follows the result registers, so a read after it sees them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_host_done <= 1'b0;
    end else begin
      acq_host_done <= ctrl_regs_post;
    end
  end

endmodule
