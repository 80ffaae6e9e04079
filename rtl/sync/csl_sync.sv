// Dump side of the integration manager, first reader of the dump queue.
// Each entry reads its channel's sync word from the SRAM, updates the bit-sync
// histogram or the secondary-code sign register, ranks the bins (csl_sync_rank)
// and counts the code mismatches (csl_sync_match) over three more stages,
// decides in the fifth and writes the word back in the sixth. Entries then
// wait with their sync info for the loop unit, and an alignment found on the
// way is posted at once.
module csl_sync
  import csl_pkg::*;
  import csl_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      track_sync_valid,
    input  csl_dump_t track_sync_dump,
    output logic      sync_track_ready,

    output logic           sync_loop_valid,
    output csl_dump_t      sync_loop_dump,
    output csl_sync_info_t sync_loop_info,
    input  logic           loop_sync_ready,

    output logic                                sync_track_align_valid,
    output logic            [CSL_CHANNEL_W-1:0] sync_track_align_channel,
    output csl_align_post_t                     sync_track_align,

    input  logic         host_sync_win_valid,
    input  csl_win_req_t host_sync_win_req,
    output logic         sync_host_win_done,
    output csl_win_rsp_t sync_host_win_rsp,

    output logic sync_host_event
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned BUFFER_DEPTH = 8;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned TARGET_SPLIT = 32;
  localparam logic [TARGET_SPLIT-1:0] POST_DELAY = TARGET_SPLIT'(128);

  // What each entry carries down the pipeline
  typedef struct packed {
    logic [CSL_CHANNEL_W-1:0]     channel;
    logic [CSL_GENERATION_W-1:0]  generation;
    logic                         start_marker;
    logic                         apply_marker;
    logic                         gap;
    logic                         last;
    logic                         aligned;
    csl_align_e                   align;
    logic                         sign_pilot;
    logic                         sign_data;
    logic [CSL_BLOCK_INDEX_W-1:0] target_block;
    logic                         target_carry;
    logic [CSL_SEC_LEN_W-1:0]     sec_len;
    logic                         replica_bit;
    logic [CSL_SYNC_CFG_W-1:0]    marker_cfg;
    logic [CSL_FIELDS-1:0]        marker_mask;
  } job_t;

  // Decisions of stage 1 that later stages need
  typedef struct packed {
    logic                       write;
    logic                       matched;
    logic                       sync_dump;
    logic [CSL_BIN_INDEX_W-1:0] position;
    logic [CSL_BIN_INDEX_W-1:0] bit_len;
  } step_t;

  function automatic csl_bin_t bin_increment(input csl_bin_t bin);
    return (bin == '1) ? bin : bin + 1'b1;
  endfunction

  // Settings
  csl_sync_settings_t settings;
  logic               count_bit;
  logic               count_sec;
  logic               count_fail;

  csl_sync_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_sync_win_valid(host_sync_win_valid),
      .host_sync_win_req  (host_sync_win_req),
      .sync_host_win_done (sync_host_win_done),
      .sync_host_win_rsp  (sync_host_win_rsp),
      .regs_settings      (settings),
      .pipe_regs_bit      (count_bit),
      .pipe_regs_sec      (count_sec),
      .pipe_regs_fail     (count_fail)
  );

  // Pipeline occupancy, in reset flops
  logic        [           STAGES:1] valid_stage;
  job_t                              job_stage   [STAGES:1];

  // Stage 0: take the head of the queue
  logic                              take_s0;
  logic                              busy_s0;
  logic                              write_s6;
  logic                              buffer_full;
  job_t                              job_s0;
  logic        [CSL_SEC_INDEX_W-1:0] replica_s0;
  // Only the sync setup and the mask of a marker are read
  /* verilator lint_off UNUSEDSIGNAL */
  csl_marker_t                       marker_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    CSL_SEC_MAX-1:0] sec_code_s1;

  always_comb begin
    busy_s0 = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (valid_stage[stage] && (job_stage[stage].channel == track_sync_dump.channel)) begin
        busy_s0 = 1'b1;
      end
    end
  end

  // The buffer takes every entry at stage 0, so a free place is one for the whole pipeline
  assign sync_track_ready = !busy_s0 && !write_s6 && !buffer_full;
  assign take_s0 = track_sync_valid && sync_track_ready;

  assign marker_s0 = csl_marker_t'(track_sync_dump.sums);

  // The replica's secondary index in the dump's own epoch, one before the
  // index that the dump names
  assign replica_s0 = (track_sync_dump.sec_index == '0) ?
      CSL_SEC_INDEX_W'(track_sync_dump.sec_len - 1'b1) : track_sync_dump.sec_index - 1'b1;

  always_comb begin
    job_s0              = '0;
    job_s0.channel      = track_sync_dump.channel;
    job_s0.generation   = track_sync_dump.generation;
    job_s0.start_marker = track_sync_dump.start_marker;
    job_s0.apply_marker = track_sync_dump.apply_marker;
    job_s0.gap          = track_sync_dump.gap;
    job_s0.last         = track_sync_dump.last;
    job_s0.aligned      = track_sync_dump.aligned;
    job_s0.align        = track_sync_dump.align;
    job_s0.sign_pilot   = track_sync_dump.sums[CSL_CORR_PROMPT].i[CSL_ACC_W-1];
    job_s0.sign_data    = track_sync_dump.sums[CSL_CORR_DATA].i[CSL_ACC_W-1];
    job_s0.target_block = track_sync_dump.boundary[CSL_SAMPLE_COUNT_W-1:CSL_SAMPLE_INDEX_W];
    job_s0.sec_len      = track_sync_dump.sec_len;
    job_s0.replica_bit  = track_sync_dump.sec_code[replica_s0];
    job_s0.marker_cfg   = marker_s0.sync_cfg;
    job_s0.marker_mask  = marker_s0.mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_stage <= '0;
    end else begin
      valid_stage <= {valid_stage[STAGES-1:1], take_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (take_s0) begin
      job_stage[1] <= job_s0;
      sec_code_s1  <= track_sync_dump.sec_code;
    end
  end

  // The target block is the dump's own block until stages 2 and 3 add the
  // post delay, low half then high half. The add sits here, and in two pieces,
  // to keep it off the path into the post register.
  always_ff @(posedge clk) begin
    if (valid_stage[1]) begin
      job_stage[2] <= job_stage[1];
      {job_stage[2].target_carry, job_stage[2].target_block[TARGET_SPLIT-1:0]} <=
          {1'b0, job_stage[1].target_block[TARGET_SPLIT-1:0]} + {1'b0, POST_DELAY};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_stage[2]) begin
      job_stage[3] <= job_stage[2];
      job_stage[3].target_block[CSL_BLOCK_INDEX_W-1:TARGET_SPLIT] <=
          job_stage[2].target_block[CSL_BLOCK_INDEX_W-1:TARGET_SPLIT] +
          (CSL_BLOCK_INDEX_W - TARGET_SPLIT)'(job_stage[2].target_carry);
    end
  end

  for (genvar stage = 4; stage <= STAGES; stage++) begin : g_job
    always_ff @(posedge clk) begin
      if (valid_stage[stage-1]) begin
        job_stage[stage] <= job_stage[stage-1];
      end
    end
  end

  // State SRAM and the trusted flags
  csl_sync_state_t                    state_rdata_s1;
  csl_sync_state_t                    state_s6;
  // Each stage reads only the fields of the entry and the step that it needs
  /* verilator lint_off UNUSEDSIGNAL */
  step_t                              step_s6;
  job_t                               job_s1;
  job_t                               job_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [CSL_CHANNELS-1:0] trusted;
  logic                               trusted_s1;

  assign write_s6 = valid_stage[STAGES] && step_s6.write;

  csl_sram_1p #(
      .WORDS(CSL_CHANNELS),
      .WIDTH($bits(csl_sync_state_t))
  ) u_state (
      .clk  (clk),
      .en   (take_s0 || write_s6),
      .write(write_s6),
      .addr (write_s6 ? job_stage[STAGES].channel : track_sync_dump.channel),
      .wdata(state_s6),
      .rdata(state_rdata_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trusted <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (write_s6 && job_stage[STAGES].start_marker &&
            (job_stage[STAGES].channel == CSL_CHANNEL_W'(channel))) begin
          trusted[channel] <= 1'b1;
        end
      end
    end
  end

  // The flag of the queue head is taken every cycle, not on take_s0, to keep
  // the ready decision off this path. Only stage 1 reads it.
  always_ff @(posedge clk) begin
    trusted_s1 <= 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (track_sync_dump.channel == CSL_CHANNEL_W'(channel)) trusted_s1 <= trusted[channel];
    end
  end

  // Stage 1: markers, the histogram bin, the sign register and the counters
  csl_sync_state_t state_next_s1;
  step_t           step_next_s1;
  csl_sync_state_t state_s2;
  step_t           step_s2;

  assign job_s1 = job_stage[1];

  always_comb begin
    csl_sync_state_t state;
    /* verilator lint_off UNUSEDSIGNAL */
    csl_sync_cfg_t cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic restart;
    logic gap_restart;
    logic searching;
    logic sign;
    logic raw;
    logic [CSL_BIN_INDEX_W-1:0] position;
    logic [CSL_BIN_INDEX_W-1:0] bit_len;

    state = state_rdata_s1;
    step_next_s1 = '0;
    raw = 1'b0;
    step_next_s1.matched = trusted_s1 && (state.generation == job_s1.generation);

    step_next_s1.sync_dump = !job_s1.start_marker && !job_s1.apply_marker &&
        step_next_s1.matched && !job_s1.last && (job_s1.align != CSL_ALIGN_CODE) &&
        !job_s1.aligned;

    // Restarts. A sync dump after a gap starts a new search, because the
    // dropped dump leaves the epoch numbering unknown.
    restart = job_s1.apply_marker && step_next_s1.matched &&
        (job_s1.marker_mask[CSL_FIELD_INTERVAL] || job_s1.marker_mask[CSL_FIELD_SYNC]);
    gap_restart = step_next_s1.sync_dump && job_s1.gap;
    if (job_s1.start_marker || restart || gap_restart) begin
      state               = '0;
      state.generation    = job_s1.generation;
      state.cfg           = state_rdata_s1.cfg;
      state.align_version = !job_s1.start_marker && (state_rdata_s1.align_version ^ restart);
    end
    if (job_s1.start_marker || (job_s1.apply_marker && step_next_s1.matched)) begin
      state.cfg = csl_sync_cfg_t'(job_s1.marker_cfg);
      step_next_s1.write = 1'b1;
    end

    cfg = state.cfg;
    bit_len = ((cfg.bit_len == '0) || (cfg.bit_len > CSL_BIT_LEN_W'(CSL_BINS))) ?
        CSL_BIT_LEN_W'(CSL_BINS) : cfg.bit_len;
    step_next_s1.bit_len = bit_len;

    position = state.bit_position;
    step_next_s1.position = position;
    sign = cfg.use_data ? job_s1.sign_data : job_s1.sign_pilot;
    searching = !state.bit_sync && !state.sec_sync && !state.sync_fail;

    if (step_next_s1.sync_dump) begin
      step_next_s1.write = 1'b1;

      // Histogram
      for (int bin = 0; bin < CSL_BINS; bin++) begin
        if ((job_s1.align == CSL_ALIGN_BIT) && searching && (state.dumps != '0) &&
            (sign != state.sign) && (position == CSL_BIN_INDEX_W'(bin))) begin
          state.histogram[bin] = bin_increment(state.histogram[bin]);
        end
      end
      state.sign = sign;
      state.bit_position = (position + 1'b1 >= bit_len) ? '0 : position + 1'b1;
      if (state.dumps != '1) state.dumps = state.dumps + 1'b1;

      // Replica secondary bit removed, then into the sign register
      raw = sign ^ job_s1.replica_bit;
      state.signs = {state.signs[CSL_SEC_MAX-2:0], raw};
      if (state.signs_count != '1) state.signs_count = state.signs_count + 1'b1;
    end

    state_next_s1 = state;
  end

  always_ff @(posedge clk) begin
    if (valid_stage[1]) begin
      state_s2 <= state_next_s1;
      step_s2  <= step_next_s1;
    end
  end

  // Stages 2 to 4: histogram ranking and lead test
  csl_bin_t                       rank_top_s5;
  logic     [CSL_BIN_INDEX_W-1:0] rank_index_s5;
  logic                           rank_lead_s5;

  csl_sync_rank u_rank (
      .clk         (clk),
      .valid_s2    (valid_stage[2]),
      .valid_s3    (valid_stage[3]),
      .valid_s4    (valid_stage[4]),
      .histogram_s2(state_s2.histogram),
      .bit_len_s2  (step_s2.bit_len),
      .bit_margin  (settings.bit_margin),
      .top_s5      (rank_top_s5),
      .index_s5    (rank_index_s5),
      .lead_s5     (rank_lead_s5)
  );

  // Stages 1 to 4: secondary-code mismatches and the run count needed
  logic                 close_s5;
  logic [CSL_RUN_W-1:0] hits_needed_s5;

  csl_sync_match u_match (
      .clk           (clk),
      .valid_s1      (valid_stage[1]),
      .valid_s2      (valid_stage[2]),
      .valid_s3      (valid_stage[3]),
      .valid_s4      (valid_stage[4]),
      .sec_code_s1   (sec_code_s1),
      .sec_len_s1    (job_stage[1].sec_len),
      .signs_s2      (state_s2.signs),
      .dumps_s2      (state_s2.dumps),
      .sec_errors    (settings.sec_errors),
      .sec_hits      (settings.sec_hits),
      .close_s5      (close_s5),
      .hits_needed_s5(hits_needed_s5)
  );

  // State and step down stages 3 to 5
  csl_sync_state_t state_s3;
  csl_sync_state_t state_s4;
  csl_sync_state_t state_s5;
  step_t           step_s3;
  step_t           step_s4;
  step_t           step_s5;

  always_ff @(posedge clk) begin
    if (valid_stage[2]) begin
      state_s3 <= state_s2;
      step_s3  <= step_s2;
    end
    if (valid_stage[3]) begin
      state_s4 <= state_s3;
      step_s4  <= step_s3;
    end
    if (valid_stage[4]) begin
      state_s5 <= state_s4;
      step_s5  <= step_s4;
    end
  end

  // Stage 5: declare, fail and post
  csl_sync_state_t state_next_s5;
  csl_sync_info_t info_next_s5;
  logic post_next_s5;
  logic bit_event_s5;
  logic sec_event_s5;
  logic fail_event_s5;

  assign job_s5 = job_stage[5];

  always_comb begin
    csl_sync_state_t state;
    logic [CSL_SEC_LEN_W-1:0] code_len;
    logic [CSL_SEC_LEN_W-1:0] gap;
    logic [CSL_SEC_LEN_W-1:0] code_index;
    logic [CSL_BIN_INDEX_W:0] ahead;
    logic searching;
    logic hit;
    logic hits_full;
    logic bit_mode;
    logic sec_mode;
    logic at_edge;

    state = state_s5;
    hits_full = 1'b0;
    at_edge = 1'b0;
    bit_event_s5 = 1'b0;
    sec_event_s5 = 1'b0;
    fail_event_s5 = 1'b0;
    post_next_s5 = 1'b0;
    code_len = job_s5.sec_len;
    bit_mode = job_s5.align == CSL_ALIGN_BIT;
    sec_mode = job_s5.align == CSL_ALIGN_SECONDARY;
    searching = !state.bit_sync && !state.sec_sync && !state.sync_fail;

    // Bit sync
    if (step_s5.sync_dump && bit_mode && searching &&
        (rank_top_s5 >= settings.bit_count) && rank_lead_s5) begin
      state.bit_sync = 1'b1;
      state.bit_edge = rank_index_s5;
      bit_event_s5   = 1'b1;
    end

    // Secondary sync: one hypothesis per dump, and one phase followed as a run
    hit = close_s5 && (state.signs_count >= code_len);
    gap = (state.since_hit == '1) ? state.since_hit : state.since_hit + 1'b1;
    if (step_s5.sync_dump && sec_mode && searching) begin
      if ((state.hits != '0) && (gap < code_len)) begin
        state.since_hit = gap;
      end else if (hit) begin
        hits_full = state.hits == '1;
        state.hits = hits_full ? state.hits : state.hits + 1'b1;
        state.since_hit = '0;
        if (state.hits >= hits_needed_s5) begin
          state.sec_sync = 1'b1;
          state.code_index = CSL_SEC_INDEX_W'(code_len - 1'b1);
          sec_event_s5 = 1'b1;
        end
      end else begin
        state.hits = '0;
        state.since_hit = gap;
      end
    end

    // Failure
    if (step_s5.sync_dump && searching && !bit_event_s5 && !sec_event_s5 &&
        (settings.timeout != '0) && (state.dumps >= settings.timeout)) begin
      state.sync_fail = 1'b1;
      fail_event_s5   = 1'b1;
    end

    // Code index of this dump's epoch after secondary sync
    code_index = {1'b0, state.code_index};
    if (step_s5.sync_dump && sec_mode && state_s5.sec_sync) begin
      code_index = (code_index + 1'b1 >= code_len) ? '0 : code_index + 1'b1;
      state.code_index = CSL_SEC_INDEX_W'(code_index);
    end

    // A post lands in the epoch after its dump, so a second sync dump after it
    // means that the entry was dropped. Post again at the next edge.
    if (step_s5.sync_dump && state_s5.posted) begin
      if (state_s5.post_seen) begin
        state.posted    = 1'b0;
        state.post_seen = 1'b0;
      end else begin
        state.post_seen = 1'b1;
      end
    end

    // Post from the dump two epochs before an edge
    ahead = {1'b0, step_s5.position} + (CSL_BIN_INDEX_W + 1)'(2);
    if (ahead >= {1'b0, step_s5.bit_len}) ahead = ahead - {1'b0, step_s5.bit_len};
    if (ahead >= {1'b0, step_s5.bit_len}) ahead = ahead - {1'b0, step_s5.bit_len};
    if (bit_mode) begin
      at_edge = state.bit_sync && (ahead == {1'b0, state.bit_edge});
    end else begin
      at_edge = state.sec_sync && (code_index + CSL_SEC_LEN_W'(2) == code_len);
    end
    if (step_s5.sync_dump && !state.posted && at_edge) begin
      state.posted = 1'b1;
      post_next_s5 = 1'b1;
    end

    state_next_s5 = state;

    info_next_s5  = '0;
    if (step_s5.matched && !job_s5.start_marker && !job_s5.apply_marker) begin
      info_next_s5.bit_sync = state.bit_sync;
      info_next_s5.sec_sync = state.sec_sync;
      info_next_s5.sync_fail = state.sync_fail;
      info_next_s5.sync_event = bit_event_s5 || sec_event_s5 || fail_event_s5;
      info_next_s5.align.valid = post_next_s5;
      info_next_s5.align.sec_valid = post_next_s5 && sec_mode;
    end
  end

  // Stage 6: write back, post and hand over
  csl_sync_info_t info_s6;
  csl_align_post_t post_entry_s6;
  logic post_s6;
  logic bit_event_s6;
  logic sec_event_s6;
  logic fail_event_s6;

  always_ff @(posedge clk) begin
    if (valid_stage[5]) begin
      state_s6 <= state_next_s5;
      step_s6 <= step_s5;
      info_s6 <= info_next_s5;
      post_entry_s6.target_block <= job_s5.target_block;
      post_entry_s6.generation <= job_s5.generation;
      post_entry_s6.align_version <= state_s5.align_version;
      post_entry_s6.align <= info_next_s5.align;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_s6       <= 1'b0;
      bit_event_s6  <= 1'b0;
      sec_event_s6  <= 1'b0;
      fail_event_s6 <= 1'b0;
    end else begin
      post_s6       <= valid_stage[5] && post_next_s5;
      bit_event_s6  <= valid_stage[5] && bit_event_s5;
      sec_event_s6  <= valid_stage[5] && sec_event_s5;
      fail_event_s6 <= valid_stage[5] && fail_event_s5;
    end
  end

  assign sync_track_align         = post_entry_s6;
  assign sync_track_align_valid   = post_s6;
  assign sync_track_align_channel = job_stage[STAGES].channel;
  assign sync_host_event          = bit_event_s6 || sec_event_s6 || fail_event_s6;
  assign count_bit                = bit_event_s6;
  assign count_sec                = sec_event_s6;
  assign count_fail               = fail_event_s6;

  // Entries wait here for the loop unit, the dump from stage 0 and its info
  // from stage 6. The counts and the handshake outputs not used here are read
  // by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  logic info_push_ready;
  logic [BUFFER_COUNT_W-1:0] info_count;
  logic dump_push_ready;
  logic dump_pop_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  csl_fifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH($bits(csl_dump_t))
  ) u_dump_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take_s0),
      .push_ready(dump_push_ready),
      .push_data (track_sync_dump),
      .pop_valid (dump_pop_valid),
      .pop_ready (sync_loop_valid && loop_sync_ready),
      .pop_data  (sync_loop_dump),
      .count     (buffer_count),
      .full      (buffer_full)
  );

  csl_fifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH($bits(csl_sync_info_t))
  ) u_info_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_stage[STAGES]),
      .push_ready(info_push_ready),
      .push_data (info_s6),
      .pop_valid (sync_loop_valid),
      .pop_ready (loop_sync_ready),
      .pop_data  (sync_loop_info),
      .count     (info_count),
      // Info never outnumbers dumps, so the dump buffer's full flag holds
      // off both and this one is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .full      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
