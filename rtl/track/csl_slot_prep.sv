// Stage 1 of the slot pipeline: builds the slot from the banks and the files.
// The cycle after the read merges a due commit, decides the arm and the
// pending update, and clears the boundary flag. Three more cycles merge the
// update, with its 72-bit carrier phase step added in pieces of at most 32
// bits.
module csl_slot_prep
  import csl_pkg::*;
  import csl_codegen_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot read
    input logic                                 sched_slot_valid,
    input logic          [   CSL_CHANNEL_W-1:0] sched_slot_channel,
    input csl_block_t                           sched_block,
    input csl_strobe_t                          sched_strobe,
    input logic                                 life_read_live,
    input logic                                 life_read_abort,
    input logic                                 life_read_apply,
    input csl_ch_state_e                        life_read_state,
    input logic          [CSL_GENERATION_W-1:0] life_read_generation,
    input logic          [      CSL_FIELDS-1:0] commit_read_mask,
    input logic                                 update_read_valid,
    input logic                                 align_read_valid,

    // Read data
    input csl_ctx_t           store_slot_ctx_s1,
    input csl_slot_setup_t    store_slot_setup_s1,
    input csl_commit_fields_t commit_slot_fields_s1,
    input csl_update_t        update_slot_entry_s1,
    input csl_align_post_t    align_slot_entry_s1,

    // Decisions back to the flops
    output logic                     prep_life_arm,
    output logic                     prep_update_clear,
    output logic                     prep_align_clear,
    output logic [CSL_CHANNEL_W-1:0] prep_channel,
    output logic                     track_host_update_missed,

    // Loop status of a merged update
    output logic                                 prep_status_write,
    output logic             [CSL_CHANNEL_W-1:0] prep_status_channel,
    output csl_loop_status_t                     prep_status,
    output logic         [CSL_STATUS_BLOCK_W-1:0] prep_status_block,

    // Loop and dump-side words of an applied commit, with the file's write mask
    output logic                               prep_cfg_write,
    output logic           [CSL_CHANNEL_W-1:0] prep_cfg_channel,
    output csl_cfg_words_t                     prep_cfg_words,
    output csl_cfg_words_t                     prep_cfg_mask,

    output csl_slot_t prep_pad_slot_s5
);

  // Alignment fields of the code generator state
  function automatic logic [CSL_CODEGEN_STATE_W-1:0] align_cleared(
      input logic [CSL_CODEGEN_STATE_W-1:0] codegen);
    csl_codegen_state_t state;
    state               = csl_codegen_state_t'(codegen);
    state.aligned       = 1'b0;
    state.align_pending = 1'b0;
    return CSL_CODEGEN_STATE_W'(state);
  endfunction

  function automatic logic [CSL_CODEGEN_STATE_W-1:0] align_posted(
      input logic [CSL_CODEGEN_STATE_W-1:0] codegen, input logic sec_valid,
      input logic [CSL_SEC_INDEX_W-1:0] sec_index);
    csl_codegen_state_t state;
    state               = csl_codegen_state_t'(codegen);
    state.align_pending = 1'b1;
    if (sec_valid) begin
      state.gen.sec_load       = 1'b1;
      state.gen.sec_load_index = sec_index;
    end
    return CSL_CODEGEN_STATE_W'(state);
  endfunction

  // Block index at or past a target, as a compare tree rather than a ripple
  // chain. The update and alignment clears go through it to 96 valid flops
  // each, and the 60-bit ripple compare that synthesis builds from >= missed
  // the clock.
  function automatic logic block_reached(input logic [CSL_BLOCK_INDEX_W-1:0] index,
                                         input logic [CSL_BLOCK_INDEX_W-1:0] target);
    localparam int unsigned LEVELS = $clog2(CSL_BLOCK_INDEX_W);
    logic [(1 << LEVELS)-1:0] greater;
    logic [(1 << LEVELS)-1:0] equal;
    greater = '0;
    equal   = '1;
    for (int unsigned bit_index = 0; bit_index < CSL_BLOCK_INDEX_W; bit_index++) begin
      greater[bit_index] = index[bit_index] && !target[bit_index];
      equal[bit_index]   = index[bit_index] == target[bit_index];
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned pair = 0; pair < ((1 << LEVELS) >> (level + 1)); pair++) begin
        greater[pair] = greater[2*pair+1] || (equal[2*pair+1] && greater[2*pair]);
        equal[pair]   = equal[2*pair+1] && equal[2*pair];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // Read cycle snapshot
  logic                                 read_valid_s1;
  logic          [   CSL_CHANNEL_W-1:0] read_channel_s1;
  logic                                 read_live_s1;
  logic                                 read_abort_s1;
  logic                                 read_apply_s1;
  csl_ch_state_e                        read_state_s1;
  logic          [CSL_GENERATION_W-1:0] read_generation_s1;
  logic          [      CSL_FIELDS-1:0] read_mask_s1;
  logic                                 read_update_s1;
  logic                                 read_align_s1;

  // Word-file write mask copies, kept apart by the attribute
  localparam int unsigned MASK_GROUP = 4;
  localparam int unsigned MASK_COPIES = CSL_CFG_W / MASK_GROUP;
  localparam int unsigned LOOP_W = $bits(csl_loop_cfg_t);
  localparam int unsigned LOOP_WORD_W = LOOP_W / CSL_LOOP_WORDS;

  logic        [CSL_LOOP_WORDS:0] words_masked_s1;
  (* dont_touch = "true" *)
  logic                           words_apply_s1;
  (* dont_touch = "true" *)
  logic                           write_mask           [MASK_COPIES];

  // Stage 1 result
  csl_slot_t                            slot_s1;
  logic                                 arm_s1;
  logic                                 update_use_s1;
  logic                                 update_missed_s1;
  logic                                 update_due_s1;
  logic                                 update_carr_s1;
  logic                                 update_rate_s1;
  logic                                 update_step_s1;

  // Update merge stages, with valid and active in reset flops
  logic          [                 1:0] live_s2;
  logic          [                 1:0] live_s3;
  logic          [                 1:0] live_s4;
  logic          [                 1:0] live_s5;
  csl_slot_t                            slot_s2;
  logic          [      CSL_FREQ_W-1:0] update_freq_s2;
  logic          [      CSL_RATE_W-1:0] update_rate_value_s2;
  logic signed   [                15:0] update_cycle_step_s2;
  logic          [     CSL_PHASE_W-1:0] update_phase_step_s2;
  logic                                 update_use_s2;
  logic                                 update_carr_s2;
  logic                                 update_rate_s2;
  logic                                 update_step_s2;
  logic signed   [                15:0] cycle_step_s3;
  logic                                 step_s3;
  logic                                 phase_carry_s3;
  csl_slot_t                            slot_s3;
  csl_slot_t                            slot_s4;
  logic                                 step_s4;
  logic                                 step_sign_s4;
  logic                                 cycles_carry_s4;
  csl_slot_t                            slot_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= sched_slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_slot_valid) begin
      read_channel_s1    <= sched_slot_channel;
      read_live_s1       <= life_read_live;
      read_abort_s1      <= life_read_abort;
      read_apply_s1      <= life_read_apply;
      read_state_s1      <= life_read_state;
      read_generation_s1 <= life_read_generation;
      read_mask_s1       <= commit_read_mask;
      read_update_s1     <= update_read_valid;
      read_align_s1      <= align_read_valid;
    end
  end

  // Arm, commit and boundary
  assign arm_s1 = read_valid_s1 && read_live_s1 && (read_state_s1 == CSL_CH_ARMED) &&
      (sched_block.index == store_slot_ctx_s1.start_block);

  always_comb begin
    slot_s1            = '0;
    slot_s1.valid      = read_valid_s1;
    slot_s1.active     = read_live_s1;
    slot_s1.channel    = read_channel_s1;
    slot_s1.generation = read_generation_s1;
    slot_s1.block      = sched_block;
    slot_s1.strobe     = sched_strobe;
    // A slot without a bank read carries zeros, not the bank's last word
    slot_s1.setup      = read_live_s1 ? store_slot_setup_s1 : '0;
    slot_s1.ctx        = read_live_s1 ? store_slot_ctx_s1 : '0;

    if (read_abort_s1) begin
      slot_s1.state = CSL_CH_STOPPED;
    end else if (arm_s1) begin
      slot_s1.state       = CSL_CH_WAIT_EPOCH;
      slot_s1.start_apply = 1'b1;
    end else begin
      slot_s1.state = read_state_s1;
    end

    if (read_apply_s1) begin
      slot_s1.commit_apply = 1'b1;
      slot_s1.commit_mask  = read_mask_s1;
      if (read_mask_s1[CSL_FIELD_CARR_FREQ]) begin
        slot_s1.ctx.carr_freq = commit_slot_fields_s1.carr_freq;
      end
      if (read_mask_s1[CSL_FIELD_CODE_RATE]) begin
        slot_s1.ctx.code_rate = commit_slot_fields_s1.code_rate;
      end
      if (read_mask_s1[CSL_FIELD_CORR]) begin
        slot_s1.setup.offset_early      = commit_slot_fields_s1.offset_early;
        slot_s1.setup.offset_very_early = commit_slot_fields_s1.offset_very_early;
      end
      if (read_mask_s1[CSL_FIELD_INTERVAL]) begin
        slot_s1.setup.interval_epochs = commit_slot_fields_s1.interval_epochs;
        slot_s1.setup.align           = commit_slot_fields_s1.align;
        slot_s1.setup.sum_shift       = commit_slot_fields_s1.sum_shift;
      end
      // A new interval or sync setup restarts the search on 1-epoch intervals
      if (read_mask_s1[CSL_FIELD_INTERVAL] || read_mask_s1[CSL_FIELD_SYNC]) begin
        slot_s1.ctx.codegen = align_cleared(slot_s1.ctx.codegen);
      end
      if (read_mask_s1[CSL_FIELD_INPUT_MODE]) begin
        slot_s1.setup.one_bit = commit_slot_fields_s1.one_bit;
      end
      if (read_mask_s1[CSL_FIELD_SHAPE]) begin
        slot_s1.setup.shape = commit_slot_fields_s1.shape;
      end
      slot_s1.ctx.setup_version = !store_slot_ctx_s1.setup_version;
      slot_s1.ctx.commit_wrote_carr = read_mask_s1[CSL_FIELD_CARR_FREQ];
      slot_s1.ctx.commit_wrote_rate = read_mask_s1[CSL_FIELD_CODE_RATE];
      slot_s1.ctx.freq_committed    = store_slot_ctx_s1.freq_committed ||
          read_mask_s1[CSL_FIELD_CARR_FREQ] || read_mask_s1[CSL_FIELD_CODE_RATE];
    end
    slot_s1.ctx.boundary_seen = 1'b0;
  end

  // Pending update: merged at its target block, dropped once it has passed
  always_comb begin
    logic generation_match;
    logic version_match;
    logic reached;
    generation_match = update_slot_entry_s1.generation == read_generation_s1;
    version_match = update_slot_entry_s1.setup_version == slot_s1.ctx.setup_version;
    update_use_s1 = read_valid_s1 && read_live_s1 && read_update_s1;
    update_due_s1 = sched_block.index == update_slot_entry_s1.target_block;
    reached = block_reached(sched_block.index, update_slot_entry_s1.target_block);
    update_missed_s1 = update_use_s1 && generation_match && reached && !update_due_s1;
    update_carr_s1   = update_slot_entry_s1.carr_freq_valid &&
        (version_match || !slot_s1.ctx.commit_wrote_carr);
    update_step_s1   = update_slot_entry_s1.cycle_step_valid &&
        (version_match || !slot_s1.ctx.commit_wrote_carr);
    update_rate_s1   = update_slot_entry_s1.code_rate_valid &&
        (version_match || !slot_s1.ctx.commit_wrote_rate);
    prep_update_clear = update_use_s1 && (!generation_match || reached);
    update_use_s1 = update_use_s1 && generation_match && update_due_s1;
  end

  // Alignment entry: same generation and target-block rules
  logic align_use_s1;
  logic align_missed_s1;
  logic align_use_s2;
  logic align_sec_s2;
  logic [CSL_SEC_INDEX_W-1:0] align_sec_index_s2;

  always_comb begin
    logic live;
    logic generation_match;
    logic due;
    logic reached;
    live = read_valid_s1 && read_live_s1 && read_align_s1;
    generation_match = align_slot_entry_s1.generation == read_generation_s1;
    due = sched_block.index == align_slot_entry_s1.target_block;
    reached = block_reached(sched_block.index, align_slot_entry_s1.target_block);
    align_missed_s1 = live && generation_match && reached && !due;
    // Only a running channel has a generator state to take the entry
    align_use_s1 = live && generation_match && due && align_slot_entry_s1.align.valid &&
        ((slot_s1.state == CSL_CH_RUNNING) || (slot_s1.state == CSL_CH_STOPPING));
    // Due or missed, the entry is used up once its block is reached
    prep_align_clear = live && (!generation_match || reached);
  end

  // The words go straight to their register file, which the marker reads later
  assign words_masked_s1 = {
    read_mask_s1[CSL_FIELD_SYNC], read_mask_s1[CSL_FIELD_LOOP+:CSL_LOOP_WORDS]
  };
  assign prep_cfg_write = read_valid_s1 && read_apply_s1 && (words_masked_s1 != '0);

  // Word-file write mask: the written fields of an apply, and all ones in
  // every other cycle so that a start writes whole words. Each mask bit
  // reaches both macro rows of the file, so one gate per field would drive
  // 64 macro pins. We register the field mask in the read cycle as one equal
  // copy per MASK_GROUP bits, so each mask gate drives eight pins. The apply
  // decision comes late from the command checks, so it goes to one flop of
  // its own and joins the copies after their flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_apply_s1 <= 1'b0;
    end else begin
      words_apply_s1 <= sched_slot_valid && life_read_apply && ({
        commit_read_mask[CSL_FIELD_SYNC], commit_read_mask[CSL_FIELD_LOOP+:CSL_LOOP_WORDS]
      } != '0);
    end
  end

  for (genvar copy = 0; copy < MASK_COPIES; copy++) begin : g_write_mask
    localparam int unsigned FIELD = (copy * MASK_GROUP < LOOP_W) ?
        CSL_FIELD_LOOP + copy * MASK_GROUP / LOOP_WORD_W : CSL_FIELD_SYNC;

    // Loaded in every cycle to keep the slot valid off this path. The copies
    // are read only with words_apply_s1, which a slot's own cycle sets.
    always_ff @(posedge clk) begin
      write_mask[copy] <= commit_read_mask[FIELD];
    end

    assign prep_cfg_mask[copy*MASK_GROUP+:MASK_GROUP] =
        {MASK_GROUP{!words_apply_s1 || write_mask[copy]}};
  end

  assign prep_cfg_channel = read_channel_s1;
  assign prep_cfg_words.loop_cfg = commit_slot_fields_s1.loop_cfg;
  assign prep_cfg_words.sync_cfg = commit_slot_fields_s1.sync_cfg;

  assign prep_life_arm = arm_s1;
  assign prep_channel  = read_channel_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_host_update_missed <= 1'b0;
      prep_status_write        <= 1'b0;
    end else begin
      track_host_update_missed <= update_missed_s1 || align_missed_s1;
      prep_status_write        <= update_use_s1 && update_slot_entry_s1.status_valid;
    end
  end

  // The status holds from the first sample of the target block
  always_ff @(posedge clk) begin
    if (update_use_s1) begin
      prep_status_channel <= read_channel_s1;
      prep_status         <= update_slot_entry_s1.status;
      prep_status_block   <= update_slot_entry_s1.target_block[CSL_STATUS_BLOCK_W-1:0];
    end
  end

  // Update and alignment entries into stage 2
  always_ff @(posedge clk) begin
    slot_s2              <= slot_s1;
    update_freq_s2       <= update_slot_entry_s1.carr_freq;
    update_rate_value_s2 <= update_slot_entry_s1.code_rate;
    update_cycle_step_s2 <= update_slot_entry_s1.cycle_step;
    update_phase_step_s2 <= update_slot_entry_s1.phase_step;
    update_use_s2        <= update_use_s1;
    update_carr_s2       <= update_carr_s1;
    update_rate_s2       <= update_rate_s1;
    update_step_s2       <= update_step_s1;
    align_use_s2         <= align_use_s1;
    align_sec_s2         <= align_slot_entry_s1.align.sec_valid;
    align_sec_index_s2   <= align_slot_entry_s1.align.sec_index;
  end

  always_ff @(posedge clk) begin
    slot_s3        <= slot_s2;
    step_s3        <= 1'b0;
    cycle_step_s3  <= update_cycle_step_s2;
    phase_carry_s3 <= 1'b0;
    if (align_use_s2) begin
      slot_s3.ctx.codegen <= align_posted(slot_s2.ctx.codegen, align_sec_s2, align_sec_index_s2);
    end
    if (update_use_s2) begin
      if (update_carr_s2) slot_s3.ctx.carr_freq <= update_freq_s2;
      if (update_rate_s2) slot_s3.ctx.code_rate <= update_rate_value_s2;
      if (update_step_s2) begin
        {phase_carry_s3, slot_s3.ctx.carr_phase} <=
            {1'b0, slot_s2.ctx.carr_phase} + {1'b0, update_phase_step_s2};
        step_s3 <= 1'b1;
      end
    end
  end

  // Cycle count, low and high halves in turn so no add is wider than 20 bits
  always_ff @(posedge clk) begin
    slot_s4         <= slot_s3;
    step_s4         <= step_s3;
    step_sign_s4    <= cycle_step_s3[15];
    cycles_carry_s4 <= 1'b0;
    if (step_s3) begin
      {cycles_carry_s4, slot_s4.ctx.carr_cycles[CSL_CYCLES_SPLIT-1:0]} <=
          {1'b0, slot_s3.ctx.carr_cycles[CSL_CYCLES_SPLIT-1:0]} +
          {1'b0, {(CSL_CYCLES_SPLIT - 16) {cycle_step_s3[15]}}, cycle_step_s3} +
          (CSL_CYCLES_SPLIT + 1)'(phase_carry_s3);
    end
  end

  always_ff @(posedge clk) begin
    slot_s5 <= slot_s4;
    if (step_s4) begin
      slot_s5.ctx.carr_cycles[CSL_CYCLES_W-1:CSL_CYCLES_SPLIT] <=
          slot_s4.ctx.carr_cycles[CSL_CYCLES_W-1:CSL_CYCLES_SPLIT] +
          {(CSL_CYCLES_W - CSL_CYCLES_SPLIT) {step_sign_s4}} +
          (CSL_CYCLES_W - CSL_CYCLES_SPLIT)'(cycles_carry_s4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s2 <= '0;
      live_s3 <= '0;
      live_s4 <= '0;
      live_s5 <= '0;
    end else begin
      live_s2 <= {slot_s1.valid, slot_s1.active};
      live_s3 <= live_s2;
      live_s4 <= live_s3;
      live_s5 <= live_s4;
    end
  end

  always_comb begin
    prep_pad_slot_s5 = slot_s5;
    {prep_pad_slot_s5.valid, prep_pad_slot_s5.active} = live_s5;
  end

endmodule
