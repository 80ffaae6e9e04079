// Code generator stage of the slot pipeline. We keep a window of eleven
// finished pilot and data chips (positions -2 to 8 around the block's first
// prompt chip) in ctx.codegen, shift in the chips that the previous block
// advanced, and pick the replica of each correlator and shape tap from the
// window. The generator steps run two per stage in stages 1 to 4 and the
// ninth in stage 5 beside the window shift. Memory codes keep the word of the
// next chip and the epoch's first word, so one fetch per slot covers a word
// crossing. Before the arm epoch an early correlator or tap can reach chips 0
// and 1, which we place into the block's window without arming.
module csl_codegen_stage
  import csl_pkg::*;
  import csl_codegen_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  csl_slot_t                       slot_in,
    output csl_slot_t                       slot_out,
    output logic                            codegen_mem_read,
    output logic      [CSL_CODE_ADDR_W-1:0] codegen_mem_addr,
    input  logic      [CSL_CODE_DATA_W-1:0] mem_codegen_data
);

  localparam int unsigned STEPS = CSL_CODEGEN_STEPS;
  localparam int unsigned WINDOW = CSL_CODEGEN_WINDOW;

  // Shift line, long enough for any step count the counter can hold
  localparam int unsigned LINE = WINDOW + (1 << CSL_CODEGEN_STEPS_W) - 1;

  typedef logic [CSL_CODEGEN_STEPS_W-1:0] steps_t;
  typedef logic [CSL_CODEGEN_ADVANCE_W-1:0] advance_t;
  typedef logic [CSL_CODEGEN_WINDOW_W-1:0] position_t;
  // Stage 4 looks up the secondary bits of the first six chips and resolves
  // the first seven, so only those are carried to it. Stage 5 resolves the
  // last two.
  localparam int unsigned LOOKED_UP = STEPS - 3;
  localparam int unsigned RESOLVED = STEPS - 2;
  localparam int unsigned LATE = STEPS - 2;

  typedef csl_codegen_chip_t [RESOLVED-1:0] resolved_chips_t;
  typedef csl_codegen_chip_t [LOOKED_UP-1:0] early_chips_t;
  typedef csl_chip_t [STEPS-1:0] values_t;
  typedef csl_chip_t [RESOLVED-1:0] early_values_t;

  typedef struct packed {
    logic [CSL_SEC_INDEX_W-1:0] pilot;
    logic [CSL_SEC_INDEX_W-1:0] data;
  } sec_index_t;

  typedef sec_index_t [LOOKED_UP-1:0] sec_indexes_t;

  // Pipeline registers
  logic                                     valid_s1;
  logic                                     valid_s2;
  logic                                     valid_s3;
  logic                                     valid_s4;
  logic                                     valid_s5;
  logic                                     valid_s6;
  csl_slot_t                                slot_s1;
  logic               [     CSL_CHIP_W-1:0] code_last_s1;
  logic               [     CSL_CHIP_W-1:0] code_last_s2;
  logic               [     CSL_CHIP_W-1:0] code_last_s3;
  logic               [     CSL_CHIP_W-1:0] code_last_s4;
  csl_slot_t                                slot_s2;
  csl_slot_t                                slot_s3;
  csl_slot_t                                slot_s4;
  csl_slot_t                                slot_s5;
  csl_slot_t                                slot_s6;
  logic                                     active_s1;
  logic                                     active_s2;
  logic                                     active_s3;
  logic                                     active_s4;
  logic                                     active_s5;
  csl_chip_t          [         WINDOW-1:0] window_pilot_s5;
  csl_chip_t          [         WINDOW-1:0] window_data_s5;
  logic                                     arm_s1;
  logic                                     arm_s2;
  logic                                     arm_s3;
  logic                                     arm_s4;
  logic                                     preview_s1;
  logic                                     preview_s2;
  logic                                     preview_s3;
  logic                                     preview_s4;
  position_t                                preview_pos_s1;
  position_t                                preview_pos_s2;
  position_t                                preview_pos_s3;
  position_t                                preview_pos_s4;
  steps_t                                   steps_s1;
  steps_t                                   steps_s2;
  steps_t                                   steps_s3;
  steps_t                                   steps_s4;
  advance_t                                 advance_s1;
  advance_t                                 advance_s2;
  advance_t                                 advance_s3;
  advance_t                                 advance_s4;
  csl_codegen_gen_t                         gen_s1;
  csl_codegen_gen_t                         gen_s2;
  csl_codegen_gen_t                         gen_s3;
  csl_codegen_gen_t                         gen_s4;
  csl_word_sel_e                            word_sel_s1;
  csl_word_sel_e                            word_sel_s2;
  csl_word_sel_e                            word_sel_s3;
  csl_word_sel_e                            word_sel_s4;
  early_chips_t                             chips_s1;
  early_chips_t                             chips_s2;
  early_chips_t                             chips_s3;
  sec_indexes_t                             sec_index_s1;
  sec_indexes_t                             sec_index_s2;
  sec_indexes_t                             sec_index_s3;
  early_values_t                            pilot_s4;
  early_values_t                            data_s4;
  csl_codegen_chip_t                        late_chip_s4;
  sec_index_t                               late_sec_index_s4;
  logic               [CSL_CODE_DATA_W-1:0] fetched_s4;
  csl_code_offset_t   [ CSL_SHAPE_TAPS-1:0] tap_offset_s5;

  // Stage 1 decode
  // A view of ctx.codegen, of which this stage reads only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  csl_codegen_state_t                       state_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     active_in;
  logic                                     arm_in;
  logic               [ CSL_REL_CHIP_W-1:0] rel_epoch_in;
  steps_t                                   steps_in;
  advance_t                                 advance_in;
  csl_codegen_gen_t                         gen_arm_in;
  csl_codegen_gen_t                         gen_start_in;
  csl_word_sel_e                            word_sel_start_in;
  logic                                     frac_carry_in;

  assign state_in = csl_codegen_state_t'(slot_in.ctx.codegen);
  assign active_in = slot_in.valid && csl_ch_started(slot_in.state);
  assign arm_in = active_in && !state_in.armed && (slot_in.state == CSL_CH_WAIT_EPOCH) &&
      slot_in.nco.epoch_valid;
  assign rel_epoch_in = slot_in.nco.code_pos[slot_in.nco.epoch_sample].rel_chip;

  // Advance of the next block: the carry of frac_15 + R shows as a wrapped
  // next fraction below the rate.
  assign frac_carry_in = slot_in.ctx.code_frac < slot_in.ctx.code_rate;
  assign advance_in = slot_in.nco.code_pos[CSL_BLOCK_SAMPLES-1].rel_chip + advance_t'(frac_carry_in);

  always_comb begin
    gen_arm_in = '0;
    for (int unsigned g = 0; g < 2; g++) begin
      gen_arm_in.lfsr[g] = slot_in.setup.lfsr[g].init &
          csl_codegen_stage_mask(slot_in.setup.lfsr[g].stages);
      gen_arm_in.left[g] = slot_in.setup.lfsr[g].short_len;
    end
    gen_arm_in.sec_pilot = slot_in.setup.sec_pilot_init;
    gen_arm_in.sec_data  = slot_in.setup.sec_data_init;
  end

  assign gen_start_in = state_in.armed ? state_in.gen : gen_arm_in;
  assign word_sel_start_in = state_in.armed ? CSL_WORD_HELD : CSL_WORD_FIRST;

  // Chips 0 and 1 ahead of the arm epoch, chip 0 at position L - chip of the
  // block. A tap at +48 on the block's last sample can reach chip 1.
  position_t                preview_pos_in;
  logic                     preview_in;

  // The distance is worked out for both values of the fraction carry, and the
  // carry only picks, because its 32-bit compare ahead of the add and the
  // window compare missed the clock. The advance wraps at its 3 bits in both.
  advance_t                 advance_plain_in;
  advance_t                 advance_carry_in;
  logic      [CSL_CHIP_W:0] preview_base_in;
  logic      [CSL_CHIP_W:0] preview_left_plain_in;
  logic      [CSL_CHIP_W:0] preview_left_carry_in;
  logic                     preview_near_in;

  assign advance_plain_in = slot_in.nco.code_pos[CSL_BLOCK_SAMPLES-1].rel_chip;
  assign advance_carry_in = advance_plain_in + advance_t'(1);
  assign preview_base_in = slot_in.ctx.epoch_at_first ?
      (CSL_CHIP_W + 1)'(0) - (CSL_CHIP_W + 1)'(slot_in.ctx.code_chip) :
      (CSL_CHIP_W + 1)'(slot_in.setup.code_len) - (CSL_CHIP_W + 1)'(slot_in.ctx.code_chip);
  assign preview_left_plain_in = preview_base_in + (CSL_CHIP_W + 1)'(advance_plain_in);
  assign preview_left_carry_in = preview_base_in + (CSL_CHIP_W + 1)'(advance_carry_in);
  assign preview_pos_in = position_t'(frac_carry_in ? preview_left_carry_in : preview_left_plain_in);
  assign preview_near_in = frac_carry_in ?
      (preview_left_carry_in <= (CSL_CHIP_W + 1)'(WINDOW - CSL_CODEGEN_BEHIND - 1)) :
      (preview_left_plain_in <= (CSL_CHIP_W + 1)'(WINDOW - CSL_CODEGEN_BEHIND - 1));

  assign preview_in = active_in && !state_in.armed && (slot_in.state == CSL_CH_WAIT_EPOCH) &&
      !slot_in.nco.epoch_valid && preview_near_in;

  // An active slot that is neither armed nor arming runs two steps for the
  // preview and writes no state. The steps do not wait for preview_in, whose
  // compares ahead of the step enables missed the clock, and stage 5 clears
  // the window of such a slot unless it previews.
  always_comb begin
    steps_in = '0;
    if (active_in && state_in.armed) begin
      steps_in = steps_t'(state_in.advance);
    end else if (arm_in) begin
      steps_in = steps_t'(STEPS) - steps_t'(rel_epoch_in);
    end else if (active_in) begin
      steps_in = steps_t'(2);
    end
  end

  // Memory fetch
  logic                       mem_any_in;
  logic                       mem_dual_in;
  logic [     CSL_CHIP_W-1:0] mem_number_in;
  logic [CSL_CODE_ADDR_W-1:0] mem_base_in;
  logic [CSL_CODE_ADDR_W-1:0] mem_word_in;
  logic                       mem_near_end_in;
  logic                       mem_read_in;
  logic [CSL_CODE_ADDR_W-1:0] mem_addr_in;

  assign mem_any_in = slot_in.setup.pilot_mem || slot_in.setup.data_mem;
  assign mem_dual_in = slot_in.setup.pilot_mem && slot_in.setup.data_mem;
  assign mem_number_in = slot_in.setup.mux ? (state_in.gen.chip >> 1) : state_in.gen.chip;
  assign mem_base_in = slot_in.setup.pilot_mem ? slot_in.setup.mem_base_pilot
                                               : slot_in.setup.mem_base_data;
  assign mem_word_in = mem_dual_in ? CSL_CODE_ADDR_W'(mem_number_in >> 4)
                                   : CSL_CODE_ADDR_W'(mem_number_in >> 5);
  assign mem_near_end_in = mem_dual_in ?
      ({1'b0, mem_number_in[3:0]} >= 5'(16 - CSL_CODEGEN_FETCH_AHEAD)) :
      (mem_number_in[4:0] >= 5'(32 - CSL_CODEGEN_FETCH_AHEAD));
  assign mem_read_in = mem_any_in && (arm_in || preview_in || (active_in && state_in.armed && mem_near_end_in &&
                                                 (steps_in != '0)));
  assign mem_addr_in = (arm_in || preview_in) ? mem_base_in : (mem_base_in + mem_word_in + CSL_CODE_ADDR_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      codegen_mem_read <= 1'b0;
    end else begin
      codegen_mem_read <= mem_read_in;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_read_in) begin
      codegen_mem_addr <= mem_addr_in;
    end
  end

  // Generator steps, two per stage up to stage 4, then the last
  csl_codegen_gen_t              gen_step_in      [STEPS];
  csl_codegen_gen_t              gen_step_out     [STEPS];
  csl_word_sel_e                 word_sel_step_in [STEPS];
  csl_word_sel_e                 word_sel_step_out[STEPS];
  csl_codegen_chip_t [STEPS-1:0] chip_chain;
  csl_slot_setup_t               step_setup       [STEPS];
  steps_t                        step_count       [STEPS];

  assign gen_step_in[0] = gen_start_in;
  assign gen_step_in[1] = gen_step_out[0];
  assign gen_step_in[2] = gen_s1;
  assign gen_step_in[3] = gen_step_out[2];
  assign gen_step_in[4] = gen_s2;
  assign gen_step_in[5] = gen_step_out[4];
  assign gen_step_in[6] = gen_s3;
  assign gen_step_in[7] = gen_step_out[6];
  assign gen_step_in[8] = gen_s4;

  assign word_sel_step_in[0] = word_sel_start_in;
  assign word_sel_step_in[1] = word_sel_step_out[0];
  assign word_sel_step_in[2] = word_sel_s1;
  assign word_sel_step_in[3] = word_sel_step_out[2];
  assign word_sel_step_in[4] = word_sel_s2;
  assign word_sel_step_in[5] = word_sel_step_out[4];
  assign word_sel_step_in[6] = word_sel_s3;
  assign word_sel_step_in[7] = word_sel_step_out[6];
  assign word_sel_step_in[8] = word_sel_s4;

  // Setup of the steps: after stage 1 its code_len is the last chip index,
  // see PREMASKED
  csl_slot_setup_t step_last_s1;
  csl_slot_setup_t step_last_s2;
  csl_slot_setup_t step_last_s3;
  csl_slot_setup_t step_last_s4;

  always_comb begin
    step_last_s1 = slot_s1.setup;
    step_last_s2 = slot_s2.setup;
    step_last_s3 = slot_s3.setup;
    step_last_s4 = slot_s4.setup;
    step_last_s1.code_len = code_last_s1;
    step_last_s2.code_len = code_last_s2;
    step_last_s3.code_len = code_last_s3;
    step_last_s4.code_len = code_last_s4;
  end

  assign step_setup[0] = slot_in.setup;
  assign step_setup[1] = slot_in.setup;
  assign step_setup[2] = step_last_s1;
  assign step_setup[3] = step_last_s1;
  assign step_setup[4] = step_last_s2;
  assign step_setup[5] = step_last_s2;
  assign step_setup[6] = step_last_s3;
  assign step_setup[7] = step_last_s3;
  assign step_setup[8] = step_last_s4;

  assign step_count[0] = steps_in;
  assign step_count[1] = steps_in;
  assign step_count[2] = steps_s1;
  assign step_count[3] = steps_s1;
  assign step_count[4] = steps_s2;
  assign step_count[5] = steps_s2;
  assign step_count[6] = steps_s3;
  assign step_count[7] = steps_s3;
  assign step_count[8] = steps_s4;

  // The second steps of stages 2 to 4 take their epoch end, short reloads
  // and Fibonacci feedback from the first. The count decrement and chip
  // increment ahead of their own compares missed the clock, and their own
  // feedback parity would follow the first step's parity and muxes.
  // Read only from the first steps of stages 2 to 4
  /* verilator lint_off UNUSEDSIGNAL */
  logic       epoch_end_ahead[STEPS];
  logic [1:0] reload_ahead   [STEPS];
  logic [1:0] feedback_ahead [STEPS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam bit GIVEN = (step == 3) || (step == 5) || (step == 7);

    logic       epoch_end_given;
    logic [1:0] reload_given;
    logic [1:0] feedback_given;

    if (GIVEN) begin : g_given
      assign epoch_end_given = epoch_end_ahead[step-1];
      assign reload_given    = reload_ahead[step-1];
      assign feedback_given  = feedback_ahead[step-1];
    end else begin : g_alone
      assign epoch_end_given = 1'b0;
      assign reload_given    = '0;
      assign feedback_given  = '0;
    end

    csl_codegen_step #(
        .PREMASKED(step >= 2),
        .GIVEN    (GIVEN)
    ) u_step (
        .setup          (step_setup[step]),
        .enable         (steps_t'(step) < step_count[step]),
        .gen_in         (gen_step_in[step]),
        .word_sel_in    (word_sel_step_in[step]),
        .epoch_end_in   (epoch_end_given),
        .reload_in      (reload_given),
        .feedback_in    (feedback_given),
        .gen_out        (gen_step_out[step]),
        .word_sel_out   (word_sel_step_out[step]),
        .chip_out       (chip_chain[step]),
        .epoch_end_ahead(epoch_end_ahead[step]),
        .reload_ahead   (reload_ahead[step]),
        .feedback_ahead (feedback_ahead[step])
    );
  end

  // The LFSR words leave stage 1 cut to their stages, which takes the stage
  // decode and its fanout off the later steps. The cut words are also what
  // the writeback stores, and every reader cuts them again.
  csl_slot_t slot_cut_in;

  always_comb begin
    slot_cut_in = slot_in;
    for (int unsigned g = 0; g < 2; g++) begin
      logic [CSL_LFSR_W-1:0] stage_mask;
      stage_mask = csl_codegen_stage_mask(slot_in.setup.lfsr[g].stages);
      slot_cut_in.setup.lfsr[g].taps       = slot_in.setup.lfsr[g].taps & stage_mask;
      slot_cut_in.setup.lfsr[g].init       = slot_in.setup.lfsr[g].init & stage_mask;
      slot_cut_in.setup.lfsr[g].mask_pilot = slot_in.setup.lfsr[g].mask_pilot & stage_mask;
      slot_cut_in.setup.lfsr[g].mask_data  = slot_in.setup.lfsr[g].mask_data & stage_mask;
    end
  end

  // Stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= slot_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_in.valid) begin
      slot_s1         <= slot_cut_in;
      code_last_s1    <= slot_in.setup.code_len - CSL_CHIP_W'(1);
      active_s1       <= active_in;
      arm_s1          <= arm_in;
      preview_s1      <= preview_in;
      preview_pos_s1  <= preview_pos_in;
      steps_s1        <= steps_in;
      advance_s1      <= advance_in;
      gen_s1          <= gen_step_out[1];
      word_sel_s1     <= word_sel_step_out[1];
      chips_s1        <= '0;
      chips_s1[1:0]   <= chip_chain[1:0];
      sec_index_s1    <= '0;
      sec_index_s1[0] <= '{gen_step_in[0].sec_pilot, gen_step_in[0].sec_data};
      sec_index_s1[1] <= '{gen_step_in[1].sec_pilot, gen_step_in[1].sec_data};
    end
  end

  // Stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      slot_s2         <= slot_s1;
      code_last_s2    <= code_last_s1;
      active_s2       <= active_s1;
      arm_s2          <= arm_s1;
      preview_s2      <= preview_s1;
      preview_pos_s2  <= preview_pos_s1;
      steps_s2        <= steps_s1;
      advance_s2      <= advance_s1;
      gen_s2          <= gen_step_out[3];
      word_sel_s2     <= word_sel_step_out[3];
      chips_s2        <= chips_s1;
      chips_s2[3:2]   <= chip_chain[3:2];
      sec_index_s2    <= sec_index_s1;
      sec_index_s2[2] <= '{gen_step_in[2].sec_pilot, gen_step_in[2].sec_data};
      sec_index_s2[3] <= '{gen_step_in[3].sec_pilot, gen_step_in[3].sec_data};
    end
  end

  // Stage 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      slot_s3         <= slot_s2;
      code_last_s3    <= code_last_s2;
      active_s3       <= active_s2;
      arm_s3          <= arm_s2;
      preview_s3      <= preview_s2;
      preview_pos_s3  <= preview_pos_s2;
      steps_s3        <= steps_s2;
      advance_s3      <= advance_s2;
      gen_s3          <= gen_step_out[5];
      word_sel_s3     <= word_sel_step_out[5];
      chips_s3        <= chips_s2;
      chips_s3[5:4]   <= chip_chain[5:4];
      sec_index_s3    <= sec_index_s2;
      sec_index_s3[4] <= '{gen_step_in[4].sec_pilot, gen_step_in[4].sec_data};
      sec_index_s3[5] <= '{gen_step_in[5].sec_pilot, gen_step_in[5].sec_data};
    end
  end

  // Pilot and data value of a chip, from its LFSR bits or a code word
  function automatic logic [3:0] resolve(
      input csl_codegen_chip_t chip, input logic [CSL_CODE_DATA_W-1:0] word_next,
      input logic [CSL_CODE_DATA_W-1:0] word_first, input logic [CSL_CODE_DATA_W-1:0] word_held,
      input logic pilot_mem, input logic data_mem);
    logic      [CSL_CODE_DATA_W-1:0] word;
    logic      [                4:0] data_bit;
    logic                            pilot_primary;
    logic                            data_primary;
    csl_chip_t                       pilot;
    csl_chip_t                       data;

    case (chip.word_sel)
      CSL_WORD_NEXT:  word = word_next;
      CSL_WORD_FIRST: word = word_first;
      default:        word = word_held;
    endcase
    data_bit = (pilot_mem && data_mem) ? {1'b1, chip.word_bit[3:0]} : chip.word_bit;
    pilot_primary = pilot_mem ? word[chip.word_bit] : chip.pilot_lfsr;
    data_primary = data_mem ? word[data_bit] : chip.data_lfsr;

    pilot = '0;
    if (chip.pilot_own) pilot = (pilot_primary ^ chip.pilot_sec) ? CSL_CHIP_MINUS : CSL_CHIP_PLUS;
    data = '0;
    if (chip.data_own) data = (data_primary ^ chip.data_sec) ? CSL_CHIP_MINUS : CSL_CHIP_PLUS;
    return {pilot, data};
  endfunction

  // Stage 4: the fetched word is valid in this cycle
  resolved_chips_t                          chips_all_s3;
  // A view of ctx.codegen, of which this stage reads only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  csl_codegen_state_t                       state_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [CSL_CODE_DATA_W-1:0] first_word_s3;
  early_values_t                            pilot_values_s3;
  early_values_t                            data_values_s3;

  assign state_s3 = csl_codegen_state_t'(slot_s3.ctx.codegen);
  assign first_word_s3 = (arm_s3 || preview_s3) ? mem_codegen_data : state_s3.first_word;

  // The eighth chip leaves its step late in this stage, so this stage
  // resolves the first seven.
  // The secondary bits of the first six chips are looked up here from their
  // registered indexes and not in their steps, because the 128-way select
  // loaded each index bit of the generator chain with some 70 gates.
  always_comb begin
    chips_all_s3[LOOKED_UP-1:0] = chips_s3;
    for (int unsigned step = 0; step < LOOKED_UP; step++) begin
      chips_all_s3[step].pilot_sec = (slot_s3.setup.sec_pilot_len != '0) &&
          slot_s3.setup.sec_pilot[sec_index_s3[step].pilot];
      chips_all_s3[step].data_sec = (slot_s3.setup.sec_data_len != '0) &&
          slot_s3.setup.sec_data[sec_index_s3[step].data];
    end
    chips_all_s3[RESOLVED-1] = chip_chain[RESOLVED-1];
  end

  for (genvar step = 0; step < RESOLVED; step++) begin : g_resolve
    assign {pilot_values_s3[step], data_values_s3[step]} = resolve(
        chips_all_s3[step],
        mem_codegen_data,
        first_word_s3,
        state_s3.word,
        slot_s3.setup.pilot_mem,
        slot_s3.setup.data_mem
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      slot_s4           <= slot_s3;
      active_s4         <= active_s3;
      arm_s4            <= arm_s3;
      preview_s4        <= preview_s3;
      preview_pos_s4    <= preview_pos_s3;
      steps_s4          <= steps_s3;
      advance_s4        <= advance_s3;
      gen_s4            <= gen_step_out[7];
      word_sel_s4       <= word_sel_step_out[7];
      code_last_s4      <= code_last_s3;
      pilot_s4          <= pilot_values_s3;
      data_s4           <= data_values_s3;
      late_chip_s4      <= chip_chain[LATE];
      late_sec_index_s4 <= '{gen_step_in[LATE].sec_pilot, gen_step_in[LATE].sec_data};
      fetched_s4        <= mem_codegen_data;
    end
  end

  // Stage 5: shift the new chips into the window and close the state
  csl_codegen_state_t            state_s4;
  csl_codegen_state_t            state_next_s4;
  csl_chip_t          [LINE-1:0] pilot_line_s4;
  csl_chip_t          [LINE-1:0] data_line_s4;
  csl_slot_t                     slot_next_s4;

  assign state_s4 = csl_codegen_state_t'(slot_s4.ctx.codegen);

  // The eighth chip with its secondary bits, and the ninth step and its
  // chip, with the words as registered here
  csl_codegen_chip_t late_chip_all_s4;
  values_t           pilot_all_s4;
  values_t           data_all_s4;

  always_comb begin
    late_chip_all_s4 = late_chip_s4;
    late_chip_all_s4.pilot_sec = (slot_s4.setup.sec_pilot_len != '0) &&
        slot_s4.setup.sec_pilot[late_sec_index_s4.pilot];
    late_chip_all_s4.data_sec = (slot_s4.setup.sec_data_len != '0) &&
        slot_s4.setup.sec_data[late_sec_index_s4.data];
  end

  always_comb begin
    logic [CSL_CODE_DATA_W-1:0] first_word;
    first_word = (arm_s4 || preview_s4) ? fetched_s4 : state_s4.first_word;
    pilot_all_s4[RESOLVED-1:0] = pilot_s4;
    data_all_s4[RESOLVED-1:0] = data_s4;
    {pilot_all_s4[LATE], data_all_s4[LATE]} = resolve(
      late_chip_all_s4,
      fetched_s4,
      first_word,
      state_s4.word,
      slot_s4.setup.pilot_mem,
      slot_s4.setup.data_mem
    );
    {pilot_all_s4[STEPS-1], data_all_s4[STEPS-1]} = resolve(
      chip_chain[STEPS-1],
      fetched_s4,
      first_word,
      state_s4.word,
      slot_s4.setup.pilot_mem,
      slot_s4.setup.data_mem
    );
  end

  // Index 0 of the line is the oldest chip
  always_comb begin
    pilot_line_s4 = '0;
    data_line_s4  = '0;
    for (int unsigned index = 0; index < WINDOW; index++) begin
      pilot_line_s4[index] = state_s4.window_pilot[index];
      data_line_s4[index]  = state_s4.window_data[index];
    end
    for (int unsigned index = 0; index < STEPS; index++) begin
      pilot_line_s4[WINDOW+index] = pilot_all_s4[index];
      data_line_s4[WINDOW+index]  = data_all_s4[index];
    end
  end

  always_comb begin
    state_next_s4 = state_s4;

    for (int unsigned index = 0; index < WINDOW; index++) begin
      state_next_s4.window_pilot[index] = pilot_line_s4[index+32'(steps_s4)];
      state_next_s4.window_data[index]  = data_line_s4[index+32'(steps_s4)];
    end

    state_next_s4.armed   = 1'b1;
    state_next_s4.advance = advance_s4;
    state_next_s4.gen     = gen_step_out[STEPS-1];

    if (arm_s4) begin
      state_next_s4.first_word = fetched_s4;
    end

    case (word_sel_step_out[STEPS-1])
      CSL_WORD_NEXT:  state_next_s4.word = fetched_s4;
      CSL_WORD_FIRST: state_next_s4.word = arm_s4 ? fetched_s4 : state_s4.first_word;
      default:        state_next_s4.word = state_s4.word;
    endcase
  end

  always_comb begin
    slot_next_s4 = slot_s4;
    if (active_s4 && (state_s4.armed || arm_s4)) begin
      slot_next_s4.ctx.codegen = CSL_CODEGEN_STATE_W'(state_next_s4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  // Window for this block's replica
  csl_chip_t [WINDOW-1:0] window_pilot_s4;
  csl_chip_t [WINDOW-1:0] window_data_s4;

  always_comb begin
    window_pilot_s4 = state_next_s4.window_pilot;
    window_data_s4  = state_next_s4.window_data;
    if (!state_s4.armed && !arm_s4) begin
      window_pilot_s4 = '0;
      window_data_s4  = '0;
      for (int unsigned index = CSL_CODEGEN_BEHIND; index < WINDOW; index++) begin
        if (preview_s4 && (32'(preview_pos_s4) + CSL_CODEGEN_BEHIND == index)) begin
          window_pilot_s4[index] = pilot_s4[0];
          window_data_s4[index]  = data_s4[0];
        end
        if (preview_s4 && (32'(preview_pos_s4) + CSL_CODEGEN_BEHIND + 1 == index)) begin
          window_pilot_s4[index] = pilot_s4[1];
          window_data_s4[index]  = data_s4[1];
        end
      end
    end
  end

  // Tap offsets, first + k x step modulo 2^8. Every tap within +/-48 keeps
  // its exact value, and a disabled tap's replica is cleared at the output.
  csl_code_offset_t [CSL_SHAPE_TAPS-1:0] tap_offset_s4;

  always_comb begin
    for (int unsigned tap = 0; tap < CSL_SHAPE_TAPS; tap++) begin
      tap_offset_s4[tap] = csl_code_offset_t'(slot_s4.setup.shape.first) +
          csl_code_offset_t'(tap * 32'(slot_s4.setup.shape.step));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      slot_s5         <= slot_next_s4;
      active_s5       <= active_s4;
      window_pilot_s5 <= window_pilot_s4;
      window_data_s5  <= window_data_s4;
      tap_offset_s5   <= tap_offset_s4;
    end
  end

  // Stage 6: replica from the window
  csl_code_offset_t [CSL_CORRELATORS-1:0] offset_s5;
  csl_replica_t                           replica_s5;
  csl_tap_replica_t                       tap_replica_s5;

  assign offset_s5[CSL_CORR_VERY_EARLY] = csl_code_offset_t'(slot_s5.setup.offset_very_early);
  assign offset_s5[CSL_CORR_EARLY] = csl_code_offset_t'(slot_s5.setup.offset_early);
  assign offset_s5[CSL_CORR_PROMPT] = '0;
  assign offset_s5[CSL_CORR_LATE] = -csl_code_offset_t'(slot_s5.setup.offset_early);
  assign offset_s5[CSL_CORR_VERY_LATE] = -csl_code_offset_t'(slot_s5.setup.offset_very_early);
  assign offset_s5[CSL_CORR_DATA] = '0;

  csl_codegen_replica #(
      .CORRELATORS(CSL_CORRELATORS),
      .DATA       (CSL_CORRELATORS'(1) << CSL_CORR_DATA)
  ) u_replica (
      .boc_log2    (slot_s5.setup.boc_log2),
      .code_pos    (slot_s5.nco.code_pos),
      .offset      (offset_s5),
      .window_pilot(window_pilot_s5),
      .window_data (window_data_s5),
      .replica     (replica_s5)
  );

  csl_codegen_replica #(
      .CORRELATORS(CSL_SHAPE_TAPS),
      .DATA       ('0)
  ) u_tap_replica (
      .boc_log2    (slot_s5.setup.boc_log2),
      .code_pos    (slot_s5.nco.code_pos),
      .offset      (tap_offset_s5),
      .window_pilot(window_pilot_s5),
      .window_data (window_data_s5),
      .replica     (tap_replica_s5)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      slot_s6             <= slot_s5;
      slot_s6.replica     <= active_s5 ? replica_s5 : '0;
      slot_s6.tap_replica <= (active_s5 && slot_s5.setup.shape.enable) ? tap_replica_s5 : '0;
    end
  end

  always_comb begin
    slot_out       = slot_s6;
    slot_out.valid = valid_s6;
  end

endmodule
