// Loop unit: closes every channel's carrier and code loops from its dumps.
// Dumps and markers are taken one at a time in queue order. Markers fill the
// channel's setup buffers and reset its state. A dump reads its state and the
// setup buffer named by its setup version, goes through the discriminators
// while the PCPC step terms are worked out, then through the loop filters and
// the lock detector side by side, posts one update and goes to the host.
module csl_loop
  import csl_pkg::*;
  import csl_loop_pkg::*;
  import csl_loop_disc_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Dump chain from the dump side (csl_dump_t includes start and apply markers)
    input  logic                                   sync_loop_valid,
    input  csl_dump_t                              sync_loop_dump,
    input  csl_sync_info_t                         sync_loop_info,
    output logic                                   loop_sync_ready,
    // To the host's record builder (markers are passed on too)
    output logic                                   loop_host_valid,
    output csl_dump_t                              loop_host_dump,
    output csl_loop_res_t                          loop_host_res,
    input  logic                                   host_loop_ready,
    // Updates into the pending update file
    output logic                                   loop_track_update_valid,
    output logic           [    CSL_CHANNEL_W-1:0] loop_track_update_channel,
    output csl_update_t                            loop_track_update,
    // Block handed to tracking
    input  logic                                   front_loop_block_valid,
    input  logic           [CSL_BLOCK_INDEX_W-1:0] front_loop_block_index,
    // Register window 0x0340-0x037F, which holds no registers
    input  logic                                   host_loop_win_valid,
    input  csl_win_req_t                           host_loop_win_req,
    output logic                                   loop_host_win_done,
    output csl_win_rsp_t                           loop_host_win_rsp,
    // Interrupt and error events
    output logic                                   loop_host_event,
    output logic                                   loop_host_late
);

  localparam int unsigned SETUP_ADDR_W = CSL_CHANNEL_W + 1;
  localparam int unsigned SETUP_WORDS = 1 << SETUP_ADDR_W;
  localparam int unsigned TARGET_LOW_W = 32;

  typedef enum logic [3:0] {
    LOOP_IDLE,
    LOOP_READ,
    LOOP_START,
    LOOP_APPLY,
    LOOP_PREP,
    LOOP_DISC,
    LOOP_WAIT,
    LOOP_CALC,
    LOOP_POST,
    LOOP_OUT
  } loop_state_e;

  loop_state_e                                                          state;

  // Channel validity in reset flops, since nothing in the RAMs is trusted after reset
  logic            [            CSL_CHANNELS-1:0]                       channel_valid;
  logic            [            CSL_CHANNELS-1:0][CSL_GENERATION_W-1:0] channel_generation;

  // Dump in process
  csl_dump_t                                                            dump_q;
  logic                                                                 bit_sync_q;
  logic                                                                 sec_sync_q;
  logic                                                                 sync_fail_q;
  csl_marker_t                                                          marker;
  csl_loop_state_t                                                      state_q;
  csl_loop_setup_t                                                      setup_q;
  csl_disc_err_t                                                        disc_q;
  logic                                                                 generation_match;
  logic            [              TARGET_LOW_W:0]                       target_low;
  logic            [       CSL_BLOCK_INDEX_W-1:0]                       target_block;
  logic            [       CSL_BLOCK_INDEX_W-1:0]                       last_block;
  logic                                                                 late;

  // PCPC mode changes at this dump
  logic                                                                 pcpc_entry;
  logic                                                                 pcpc_exit;
  logic                                                                 disc_first;
  logic                                                                 disc_have;
  logic                                                                 step_have;
  logic                                                                 calc_have;
  logic                                                                 lock_have;

  // Step terms worked out beside the discriminators
  logic                                                                 step_start;
  logic                                                                 step_done;
  logic                                                                 step_length_valid;
  logic            [CSL_LOOP_RECIP_DIVISOR_W-1:0]                       step_length;
  logic            [        CSL_LOOP_RECIP_W-1:0]                       step_recip;
  logic            [                        31:0]                       step_corr;
  logic                                                                 step_carry_valid;
  logic            [                        63:0]                       step_carry;

  // Lock detector
  logic                                                                 lock_start;
  logic                                                                 lock_done;
  csl_loop_state_t                                                      lock_state;
  logic            [                        15:0]                       lock_flags;

  // Results of the filter steps
  logic                                                                 calc_start;
  logic                                                                 calc_done;
  csl_loop_state_t                                                      calc_state;
  logic            [              CSL_FREQ_W-1:0]                       calc_carr_freq;
  logic                                                                 calc_carr_valid;
  logic            [              CSL_RATE_W-1:0]                       calc_code_rate;
  logic                                                                 calc_code_valid;
  logic            [                        15:0]                       calc_flags;
  logic                                                                 calc_step_valid;
  logic            [   CSL_LOOP_CYCLE_STEP_W-1:0]                       calc_cycle_step;
  logic            [             CSL_PHASE_W-1:0]                       calc_phase_step;
  logic            [             CSL_PHASE_W-1:0]                       calc_residual_phase;
  logic            [              CSL_FREQ_W-1:0]                       calc_residual_rate;
  logic            [                        15:0]                       flags;

  // RAM ports
  logic                                                                 state_ram_en;
  logic                                                                 state_ram_write;
  logic            [           CSL_CHANNEL_W-1:0]                       state_ram_addr;
  csl_loop_state_t                                                      state_ram_wdata;
  csl_loop_state_t                                                      state_ram_rdata;
  logic                                                                 setup_ram_en;
  logic                                                                 setup_ram_write;
  logic            [            SETUP_ADDR_W-1:0]                       setup_ram_addr;
  csl_loop_cfg_t                                                        setup_ram_wdata;
  csl_loop_cfg_t                                                        setup_ram_rdata;

  // Discriminator port
  logic                                                                 core_disc_valid;
  logic                                                                 disc_core_ready;
  csl_disc_in_t                                                         core_disc_in;
  logic                                                                 disc_core_valid;
  csl_disc_out_t                                                        disc_core_out;
  logic            [           CSL_CHANNEL_W-1:0]                       disc_core_tag;

  logic                                                                 intake;
  logic                                                                 out_of_reset;
  logic                                                                 record_next;
  logic            [                        15:0]                       sync_flags;
  logic                                                                 unused_bits;

  // Flag bits that the dump side owns
  always_comb begin
    sync_flags                     = '0;
    sync_flags[CSL_FLAG_BIT_SYNC]  = bit_sync_q;
    sync_flags[CSL_FLAG_SEC_SYNC]  = sec_sync_q;
    sync_flags[CSL_FLAG_SYNC_FAIL] = sync_fail_q;
  end

  assign marker = csl_marker_t'(dump_q.sums);

  // A channel number of 96 or more matches nothing
  always_comb begin
    generation_match = 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (dump_q.channel == CSL_CHANNEL_W'(channel)) begin
        generation_match = channel_valid[channel] &&
            (channel_generation[channel] == dump_q.generation);
      end
    end
  end

  // No intake during reset or in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign loop_sync_ready = (state == LOOP_IDLE) && out_of_reset;
  assign intake = sync_loop_valid && loop_sync_ready;

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LOOP_IDLE;
    end else begin
      unique case (state)
        LOOP_IDLE: if (intake) state <= LOOP_READ;

        LOOP_READ: begin
          if (dump_q.start_marker) begin
            state <= LOOP_START;
          end else if (dump_q.apply_marker) begin
            state <= LOOP_APPLY;
          end else if (generation_match) begin
            state <= LOOP_PREP;
          end else begin
            state <= LOOP_OUT;
          end
        end

        LOOP_START, LOOP_APPLY: state <= LOOP_OUT;
        LOOP_PREP: state <= LOOP_DISC;
        LOOP_DISC: if (disc_core_ready) state <= LOOP_WAIT;
        LOOP_WAIT: if (disc_have && step_have) state <= LOOP_CALC;
        LOOP_CALC: if (calc_have && lock_have) state <= LOOP_POST;
        LOOP_POST: state <= LOOP_OUT;
        LOOP_OUT: if (host_loop_ready) state <= LOOP_IDLE;
        default: state <= LOOP_IDLE;
      endcase
    end
  end

  // Results that arrive in any order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_first <= 1'b0;
      disc_have  <= 1'b0;
      step_have  <= 1'b0;
      calc_have  <= 1'b0;
      lock_have  <= 1'b0;
    end else begin
      disc_first <= (state == LOOP_PREP);
      if (state == LOOP_PREP) begin
        disc_have <= 1'b0;
        step_have <= !(setup_q.pcpc || pcpc_exit);
        calc_have <= 1'b0;
        lock_have <= 1'b0;
      end else begin
        if (disc_core_valid) disc_have <= 1'b1;
        if (step_done) step_have <= 1'b1;
        if (calc_done) calc_have <= 1'b1;
        if (lock_done) lock_have <= 1'b1;
      end
    end
  end

  // Channel validity and generation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_valid      <= '0;
      channel_generation <= '0;
    end else if (state == LOOP_START) begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (dump_q.channel == CSL_CHANNEL_W'(channel)) begin
          channel_valid[channel]      <= 1'b1;
          channel_generation[channel] <= dump_q.generation;
        end
      end
    end
  end

  // Intake, working state and the update target
  always_ff @(posedge clk) begin
    if (intake) begin
      dump_q <= sync_loop_dump;
      bit_sync_q <= sync_loop_info.bit_sync;
      sec_sync_q <= sync_loop_info.sec_sync;
      sync_fail_q <= sync_loop_info.sync_fail;
      target_low <= {1'b0, sync_loop_dump.boundary[TARGET_LOW_W+CSL_SAMPLE_INDEX_W-1:CSL_SAMPLE_INDEX_W]} +
          (TARGET_LOW_W + 1)'(CSL_LOOP_TARGET_DELAY);
    end

    if (state == LOOP_READ) begin
      state_q <= state_ram_rdata;
      setup_q <= csl_loop_decode(setup_ram_rdata);
      target_block[TARGET_LOW_W-1:0] <= target_low[TARGET_LOW_W-1:0];
      target_block[CSL_BLOCK_INDEX_W-1:TARGET_LOW_W] <=
          dump_q.boundary[CSL_SAMPLE_COUNT_W-1:TARGET_LOW_W+CSL_SAMPLE_INDEX_W] +
          (CSL_BLOCK_INDEX_W - TARGET_LOW_W)'(target_low[TARGET_LOW_W]);
    end

    // A change of interval length or input mode restarts the windows, and
    // entering PCPC starts H1 to H4 from zero residual and the current word.
    // The entry takes the zero residual published outside PCPC as its
    // reference, so a first residual just below zero moves a cycle into the NCO.
    if (state == LOOP_PREP) begin
      if ((state_q.epochs != dump_q.interval_epochs) || (state_q.one_bit != dump_q.one_bit)) begin
        state_q <= csl_loop_restart(state_q);
      end
      state_q.epochs  <= dump_q.interval_epochs;
      state_q.one_bit <= dump_q.one_bit;
      if (pcpc_entry) begin
        state_q.theta      <= '0;
        state_q.omega      <= '0;
        state_q.g          <= '0;
        state_q.raw_valid  <= 1'b0;
        state_q.step_valid <= 1'b0;
        state_q.res_valid  <= 1'b1;
        state_q.res_phase  <= '0;
        state_q.res_rate   <= '0;
        state_q.res_target <= target_block;
        state_q.v          <= {dump_q.carr_freq, 32'h0};
        state_q.a          <= '0;
      end

      // History across a dropped dump
      if (dump_q.gap) begin
        state_q.prev_valid  <= 1'b0;
        state_q.raw_valid   <= 1'b0;
        state_q.step_valid  <= 1'b0;
        state_q.bound_valid <= 1'b0;
      end
    end

    // Only the errors are held for the filters. The lock detector starts on the
    // same valid and takes the prompt and BOC fields from disc_core_out itself.
    if (disc_core_valid) begin
      disc_q.phase_err <= disc_core_out.phase_err;
      disc_q.freq_err  <= disc_core_out.freq_err;
      disc_q.code_err  <= disc_core_out.code_err;
    end

    // Lock fields come from the lock detector, the rest from the filters
    if (state == LOOP_CALC && calc_have && lock_have) begin
      state_q            <= calc_state;
      state_q.prev_i     <= lock_state.prev_i;
      state_q.prev_q     <= lock_state.prev_q;
      state_q.prev_valid <= lock_state.prev_valid;
      state_q.e_prev     <= lock_state.e_prev;
      state_q.pli        <= lock_state.pli;
      state_q.locked     <= lock_state.locked;
      state_q.slips      <= lock_state.slips;
      state_q.cn0        <= lock_state.cn0;
      state_q.cn0_valid  <= lock_state.cn0_valid;
      state_q.win_count  <= lock_state.win_count;
      state_q.sum_i      <= lock_state.sum_i;
      state_q.sum_q      <= lock_state.sum_q;
      state_q.sum_p      <= lock_state.sum_p;
      flags              <= calc_flags | lock_flags;
    end
  end

  assign pcpc_entry = setup_q.pcpc && !state_q.pcpc_on;
  assign pcpc_exit  = !setup_q.pcpc && state_q.pcpc_on;
  assign step_start = disc_first && (setup_q.pcpc || pcpc_exit);
  assign lock_start = disc_core_valid && (state == LOOP_WAIT);
  assign calc_start = (state == LOOP_WAIT) && disc_have && step_have;

  // State RAM, read at intake and written by a start, a restarting apply or a dump
  always_comb begin
    state_ram_en    = intake;
    state_ram_write = 1'b0;
    state_ram_addr  = intake ? sync_loop_dump.channel : dump_q.channel;
    state_ram_wdata = state_q;
    unique case (state)
      LOOP_START: begin
        state_ram_en            = 1'b1;
        state_ram_write         = 1'b1;
        state_ram_wdata         = '0;
        state_ram_wdata.v       = {dump_q.carr_freq, 32'h0};
        state_ram_wdata.vc      = {dump_q.code_rate, 32'h0};
        state_ram_wdata.f_ref   = dump_q.carr_freq;
        state_ram_wdata.r_ref   = dump_q.code_rate;
        state_ram_wdata.pli     = CSL_LOOP_PLI_RESTART;
        state_ram_wdata.epochs  = dump_q.interval_epochs;
        state_ram_wdata.one_bit = dump_q.one_bit;
        state_ram_wdata.pcpc_on = csl_loop_decode(marker.loop_cfg).pcpc;
      end
      LOOP_APPLY: begin
        state_ram_en = generation_match && (marker.mask[CSL_FIELD_INTERVAL] ||
            marker.mask[CSL_FIELD_INPUT_MODE] || marker.mask[CSL_FIELD_CODE_RATE]);
        state_ram_write = state_ram_en;
        if (marker.mask[CSL_FIELD_INTERVAL] || marker.mask[CSL_FIELD_INPUT_MODE]) begin
          state_ram_wdata = csl_loop_restart(state_q);
        end
        if (marker.mask[CSL_FIELD_CODE_RATE]) state_ram_wdata.r_ref = dump_q.code_rate;
      end
      LOOP_POST: begin
        state_ram_en    = 1'b1;
        state_ram_write = 1'b1;
      end
      default: ;
    endcase
  end

  csl_sram_1p #(
      .WORDS(CSL_CHANNELS),
      .WIDTH($bits(csl_loop_state_t))
  ) u_state_ram (
      .clk  (clk),
      .en   (state_ram_en),
      .write(state_ram_write),
      .addr (state_ram_addr),
      .wdata(state_ram_wdata),
      .rdata(state_ram_rdata)
  );

  // Setup buffers, one per setup version
  always_comb begin
    setup_ram_en    = intake;
    setup_ram_write = 1'b0;
    setup_ram_addr  = {sync_loop_dump.setup_version, sync_loop_dump.channel};
    setup_ram_wdata = marker.loop_cfg;
    if (state == LOOP_START) begin
      setup_ram_en    = 1'b1;
      setup_ram_write = 1'b1;
      setup_ram_addr  = {1'b0, dump_q.channel};
    end else if (state == LOOP_APPLY) begin
      setup_ram_en    = generation_match;
      setup_ram_write = generation_match;
      setup_ram_addr  = {dump_q.setup_version, dump_q.channel};
    end
  end

  csl_sram_1p #(
      .WORDS(SETUP_WORDS),
      .WIDTH($bits(csl_loop_cfg_t))
  ) u_setup_ram (
      .clk  (clk),
      .en   (setup_ram_en),
      .write(setup_ram_write),
      .addr (setup_ram_addr),
      .wdata(setup_ram_wdata),
      .rdata(setup_ram_rdata)
  );

  // Discriminator request
  assign core_disc_valid = (state == LOOP_DISC);

  always_comb begin
    core_disc_in            = '0;
    core_disc_in.sums       = dump_q.sums;
    core_disc_in.prev_i     = state_q.prev_i;
    core_disc_in.prev_q     = state_q.prev_q;
    core_disc_in.prev_valid = state_q.prev_valid;
    core_disc_in.rotate     = (setup_q.pcpc || state_q.pcpc_on) ? state_q.theta : '0;
    core_disc_in.carr_disc  = csl_carr_disc_e'(setup_q.carr_disc);
    core_disc_in.carr_data  = setup_q.carr_data;
    core_disc_in.fll_data   = setup_q.fll_data;
    core_disc_in.dll_wide   = setup_q.dll_wide;
  end

  csl_loop_disc #(
      .TAG_W(CSL_CHANNEL_W)
  ) u_disc (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_disc_valid(core_disc_valid),
      .disc_core_ready(disc_core_ready),
      .core_disc_in   (core_disc_in),
      .core_disc_tag  (dump_q.channel),
      .disc_core_valid(disc_core_valid),
      .disc_core_out  (disc_core_out),
      .disc_core_tag  (disc_core_tag)
  );

  csl_loop_step u_step (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_step_start       (step_start),
      .seq_step_state       (state_q),
      .seq_step_boundary    (dump_q.boundary),
      .seq_step_target      (target_block),
      .step_seq_done        (step_done),
      .step_seq_length_valid(step_length_valid),
      .step_seq_length      (step_length),
      .step_seq_recip       (step_recip),
      .step_seq_corr        (step_corr),
      .step_seq_carry_valid (step_carry_valid),
      .step_seq_carry       (step_carry)
  );

  csl_loop_lock u_lock (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_lock_start(lock_start),
      .seq_lock_state(state_q),
      .seq_lock_setup(setup_q),
      .seq_lock_disc (disc_core_out),
      .lock_seq_done (lock_done),
      .lock_seq_state(lock_state),
      .lock_seq_flags(lock_flags)
  );

  csl_loop_calc u_calc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_calc_start         (calc_start),
      .seq_calc_state         (state_q),
      .seq_calc_setup         (setup_q),
      .seq_calc_disc          (disc_q),
      .seq_calc_carr_freq     (dump_q.carr_freq),
      .seq_calc_code_rate     (dump_q.code_rate),
      .seq_calc_freq_committed(dump_q.freq_committed),
      .seq_calc_boundary      (dump_q.boundary),
      .seq_calc_target        (target_block),
      .seq_calc_exit          (pcpc_exit),
      .seq_calc_length_valid  (step_length_valid),
      .seq_calc_length        (step_length),
      .seq_calc_recip         (step_recip),
      .seq_calc_corr          (step_corr),
      .seq_calc_carry_valid   (step_carry_valid),
      .seq_calc_carry         (step_carry),
      .calc_seq_done          (calc_done),
      .calc_seq_state         (calc_state),
      .calc_seq_carr_freq     (calc_carr_freq),
      .calc_seq_carr_valid    (calc_carr_valid),
      .calc_seq_code_rate     (calc_code_rate),
      .calc_seq_code_valid    (calc_code_valid),
      .calc_seq_step_valid    (calc_step_valid),
      .calc_seq_cycle_step    (calc_cycle_step),
      .calc_seq_phase_step    (calc_phase_step),
      .calc_seq_residual_phase(calc_residual_phase),
      .calc_seq_residual_rate (calc_residual_rate),
      .calc_seq_flags         (calc_flags)
  );

  // Last block handed to tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_block <= '0;
    end else if (front_loop_block_valid) begin
      last_block <= front_loop_block_index;
    end
  end

  // A block handed in this cycle counts, so a post is never decided on a stale index
  assign late = (target_block <= last_block) ||
      (front_loop_block_valid && (target_block <= front_loop_block_index));

  // Update post and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_track_update_valid <= 1'b0;
      loop_host_late          <= 1'b0;
      loop_host_event         <= 1'b0;
    end else begin
      loop_track_update_valid <= (state == LOOP_POST) && !dump_q.last && !late;
      loop_host_late <= (state == LOOP_POST) && !dump_q.last && late;
      loop_host_event         <= (state == LOOP_POST) && !dump_q.last && !late &&
          (flags[CSL_FLAG_LOCK_LOSS] || flags[CSL_FLAG_PHASE_JUMP] || flags[CSL_FLAG_HALF_CYCLE]);
    end
  end

  always_ff @(posedge clk) begin
    if (state == LOOP_POST) begin
      loop_track_update_channel               <= dump_q.channel;
      loop_track_update                       <= '0;
      loop_track_update.target_block          <= target_block;
      loop_track_update.generation            <= dump_q.generation;
      loop_track_update.setup_version         <= dump_q.setup_version;
      loop_track_update.carr_freq_valid       <= calc_carr_valid;
      loop_track_update.code_rate_valid       <= calc_code_valid;
      loop_track_update.status_valid          <= 1'b1;
      loop_track_update.carr_freq             <= calc_carr_valid ? calc_carr_freq : '0;
      loop_track_update.code_rate             <= calc_code_valid ? calc_code_rate : '0;
      loop_track_update.cycle_step_valid      <= calc_step_valid;
      loop_track_update.cycle_step            <= calc_cycle_step;
      loop_track_update.phase_step            <= calc_phase_step;
      loop_track_update.status.residual_phase <= calc_residual_phase;
      loop_track_update.status.residual_rate  <= calc_residual_rate;
      loop_track_update.status.cn0            <= state_q.cn0;
      loop_track_update.status.flags          <= flags | sync_flags;
    end
  end

  // Record to the host, with a zero result for markers and unprocessed dumps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_host_valid <= 1'b0;
    end else if (loop_host_valid) begin
      loop_host_valid <= !host_loop_ready;
    end else begin
      loop_host_valid <= record_next;
    end
  end

  always_comb begin
    unique case (state)
      LOOP_READ: record_next = !dump_q.start_marker && !dump_q.apply_marker && !generation_match;
      LOOP_START, LOOP_APPLY, LOOP_POST: record_next = 1'b1;
      default: record_next = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == LOOP_READ || state == LOOP_START || state == LOOP_APPLY) begin
      loop_host_dump <= dump_q;
      loop_host_res  <= '0;
    end
    if (state == LOOP_POST) begin
      loop_host_dump          <= dump_q;
      loop_host_res.phase_err <= disc_q.phase_err;
      loop_host_res.code_err  <= disc_q.code_err;
      loop_host_res.cn0       <= state_q.cn0;
      loop_host_res.flags     <= flags | sync_flags;
    end
  end

  // No global registers, so every window access is refused
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_host_win_done <= 1'b0;
    end else begin
      loop_host_win_done <= host_loop_win_valid;
    end
  end

  assign loop_host_win_rsp = '{error: 1'b1, rdata: '0};
  assign unused_bits = ^{
    host_loop_win_req,
    disc_core_tag,
    lock_state,
    marker.pad,
    marker.sync_cfg,
    sync_loop_info.sync_event,
    sync_loop_info.align
  };

endmodule
