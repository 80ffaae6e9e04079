// Assertions on csl_codegen_stage, bound to every instance
module csl_codegen_chk
  import csl_pkg::*;
  import csl_codegen_pkg::*;
(
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only a few fields of the slots and the stage views are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_slot_t slot_in,
    input csl_slot_t slot_out,
    input csl_slot_t slot_s1,
    input csl_slot_t slot_s3,
    input csl_slot_t slot_s4,
    input csl_slot_t slot_s5,
    input csl_codegen_state_t state_in,
    input csl_codegen_state_t state_s4,
    input csl_codegen_state_t state_next_s4,
    input csl_codegen_chip_t [CSL_CODEGEN_STEPS-3:0] chips_all_s3,
    input csl_codegen_chip_t late_chip_s4,
    input csl_codegen_chip_t last_chip_s4,
    input csl_slot_setup_t step_setup[CSL_CODEGEN_STEPS],
    input csl_codegen_gen_t gen_step_in[CSL_CODEGEN_STEPS],
    input logic epoch_end_ahead[CSL_CODEGEN_STEPS],
    input logic [1:0] reload_ahead[CSL_CODEGEN_STEPS],
    input logic [1:0] feedback_ahead[CSL_CODEGEN_STEPS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic codegen_mem_read,
    input logic valid_s1,
    input logic valid_s2,
    input logic valid_s3,
    input logic valid_s4,
    input logic valid_s5,
    input logic valid_s6,
    input logic active_in,
    input logic active_s4,
    input logic active_s5,
    input logic arm_in,
    input logic arm_s3,
    input logic arm_s4,
    input logic [CSL_CODEGEN_STEPS_W-1:0] steps_in,
    input logic [CSL_CODEGEN_STEPS_W-1:0] steps_s3,
    input logic [CSL_CODEGEN_STEPS_W-1:0] steps_s4,
    input logic [CSL_CODEGEN_ADVANCE_W-1:0] advance_in
);

  localparam int unsigned SPAN_W = CSL_CHIP_W + 2;
  localparam int unsigned LATE = CSL_CODEGEN_STEPS - 2;

  // The state must fill its context field exactly
  if ($bits(csl_codegen_state_t) != CSL_CODEGEN_STATE_W) begin : g_state_size
    $error(
        "csl_codegen_state_t is %0d bits, not %0d", $bits(csl_codegen_state_t), CSL_CODEGEN_STATE_W
    );
  end

  logic                     uses_next_s3;
  logic                     uses_next_s4;
  logic                     mem_code_s3;
  logic signed [SPAN_W-1:0] window_gap_s4;
  logic signed [SPAN_W-1:0] len_s4;
  logic                     mem_code_s4;

  assign mem_code_s4 = slot_s4.setup.pilot_mem || slot_s4.setup.data_mem;

  always_comb begin
    uses_next_s3 = 1'b0;
    for (int unsigned step = 0; step < CSL_CODEGEN_STEPS - 2; step++) begin
      if ((CSL_CODEGEN_STEPS_W'(step) < steps_s3) && (chips_all_s3[step].word_sel == CSL_WORD_NEXT)) begin
        uses_next_s3 = 1'b1;
      end
    end
  end

  assign uses_next_s4 =
      ((CSL_CODEGEN_STEPS_W'(LATE) < steps_s4) && (late_chip_s4.word_sel == CSL_WORD_NEXT)) ||
      ((CSL_CODEGEN_STEPS_W'(LATE + 1) < steps_s4) && (last_chip_s4.word_sel == CSL_WORD_NEXT));

  assign mem_code_s3 = slot_s3.setup.pilot_mem || slot_s3.setup.data_mem;

  // After the slot the generator stands at position 9 of the block, which is
  // chip_next - advance + 9 in the epoch
  assign len_s4 = SPAN_W'(slot_s4.setup.code_len);
  assign window_gap_s4 = SPAN_W'(slot_s4.ctx.code_chip) +
      SPAN_W'(CSL_CODEGEN_WINDOW - CSL_CODEGEN_BEHIND) - SPAN_W'(state_next_s4.advance) -
      SPAN_W'(state_next_s4.gen.chip);

  // Look-ahead of the second steps in stages 2 to 4 against their own
  // compares and, for a Fibonacci LFSR, their own feedback
  logic [2:0] ahead_ok;

  always_comb begin
    for (int unsigned pair = 0; pair < 3; pair++) begin
      int unsigned step;
      logic        agree;
      step  = 2 * pair + 3;
      agree = epoch_end_ahead[step-1] == (gen_step_in[step].chip == step_setup[step].code_len);
      for (int unsigned g = 0; g < 2; g++) begin
        if (reload_ahead[step-1][g] != ((step_setup[step].lfsr[g].short_len != '0) &&
                                        (gen_step_in[step].left[g] == CSL_SHORT_W'(1)))) begin
          agree = 1'b0;
        end
        if (!step_setup[step].lfsr[g].galois &&
            (feedback_ahead[step-1][g] !=
             ^(gen_step_in[step].lfsr[g] & step_setup[step].lfsr[g].taps))) begin
          agree = 1'b0;
        end
      end
      ahead_ok[pair] = agree;
    end
  end

  stage_2_ahead_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> ahead_ok[0]);

  stage_3_ahead_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> ahead_ok[1]);

  stage_4_ahead_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> ahead_ok[2]);

  // Memory reads
  one_read_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) codegen_mem_read |-> valid_s1);

  reads_only_for_memory_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      codegen_mem_read |-> slot_s1.setup.pilot_mem || slot_s1.setup.data_mem);

  next_word_was_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s3 && mem_code_s3 && (uses_next_s3 || arm_s3) |-> $past(
      codegen_mem_read, 2
  ));

  late_next_word_was_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && mem_code_s4 && uses_next_s4 |-> $past(
      codegen_mem_read, 3
  ));

  // Rate limit: six chips a block in steady state, nine at the arm
  advance_at_most_six :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_in |-> advance_in <= CSL_CODEGEN_ADVANCE_W'(6));

  steady_steps_at_most_six :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_in && state_in.armed |-> steps_in <= CSL_CODEGEN_STEPS_W'(6));

  // The arm epoch's sample lies at most six chips past the block's first
  arm_steps_at_most_nine :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_in |-> steps_in <= CSL_CODEGEN_STEPS_W'(CSL_CODEGEN_STEPS) && steps_in >= 3);

  // Window consistency
  window_matches_code_nco :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && active_s4 && (state_s4.armed || arm_s4) |->
          (window_gap_s4 == '0) || (window_gap_s4 == len_s4) || (window_gap_s4 == -len_s4));

  generator_chip_below_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && active_s4 && (state_next_s4.armed) |->
          state_next_s4.gen.chip < slot_s4.setup.code_len);

  // The dump side reads the generator's secondary index at a closing slot as
  // that of the epoch that opens there, so the generator must have passed
  // the epoch by then
  generator_past_prompt_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && active_s4 && state_s4.armed && slot_s4.nco.epoch_valid &&
      (slot_s4.setup.code_len >= CSL_CHIP_W'(32))
      |-> state_next_s4.gen.chip < CSL_CHIP_W'(16));

  unarmed_state_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_in && !state_in.armed |-> slot_in.ctx.codegen == '0);

  // Shape taps: the command checks keep every enabled tap within 1.5 chips,
  // which the window covers, and a disabled block gets no tap replica
  logic taps_in_span_s5;

  always_comb begin
    taps_in_span_s5 = 1'b1;
    for (int tap = 0; tap < int'(CSL_SHAPE_TAPS); tap++) begin
      int offset;
      offset = int'(slot_s5.setup.shape.first) + tap * int'(slot_s5.setup.shape.step);
      if ((offset < -int'(CSL_SHAPE_SPAN)) || (offset > int'(CSL_SHAPE_SPAN))) begin
        taps_in_span_s5 = 1'b0;
      end
    end
  end

  enabled_taps_in_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && active_s5 && slot_s5.setup.shape.enable |-> taps_in_span_s5);

  disabled_taps_replica_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s6 && !slot_out.setup.shape.enable |-> slot_out.tap_replica == '0);

  // Fixed latency
  latency_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_in.valid |-> ##CSL_CODEGEN_LATENCY slot_out.valid);

  no_slot_from_nowhere :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid |-> $past(
      slot_in.valid, CSL_CODEGEN_LATENCY
  ));

endmodule

bind csl_codegen_stage csl_codegen_chk u_csl_codegen_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_in         (slot_in),
    .slot_out        (slot_out),
    .slot_s1         (slot_s1),
    .slot_s3         (slot_s3),
    .slot_s4         (slot_s4),
    .slot_s5         (slot_s5),
    .state_in        (state_in),
    .state_s4        (state_s4),
    .state_next_s4   (state_next_s4),
    .chips_all_s3    (chips_all_s3),
    .late_chip_s4    (late_chip_s4),
    .last_chip_s4    (chip_chain[CSL_CODEGEN_STEPS-1]),
    .step_setup      (step_setup),
    .gen_step_in     (gen_step_in),
    .epoch_end_ahead (epoch_end_ahead),
    .reload_ahead    (reload_ahead),
    .feedback_ahead  (feedback_ahead),
    .codegen_mem_read(codegen_mem_read),
    .valid_s1        (valid_s1),
    .valid_s2        (valid_s2),
    .valid_s3        (valid_s3),
    .valid_s4        (valid_s4),
    .valid_s5        (valid_s5),
    .valid_s6        (valid_s6),
    .active_in       (active_in),
    .active_s4       (active_s4),
    .active_s5       (active_s5),
    .arm_in          (arm_in),
    .arm_s3          (arm_s3),
    .arm_s4          (arm_s4),
    .steps_in        (steps_in),
    .steps_s3        (steps_s3),
    .steps_s4        (steps_s4),
    .advance_in      (advance_in)
);
