// One chip of the code generator: outputs of the current LFSR states, then
// the step of both LFSRs, the epoch chip index and the secondary indices.
// With enable low the position passes through, and csl_codegen_stage drops
// the chip by its step count. A premasked step also works out the epoch end,
// short reloads and Fibonacci feedback of the step after it, which that step
// can take as given.
module csl_codegen_step
  import csl_pkg::*;
  import csl_codegen_pkg::*;
#(
    // Set when the LFSR words of the setup are already cut to their stages
    // and code_len holds the last chip index, code_len - 1
    parameter bit PREMASKED = 1'b0,
    // Set when epoch_end_in, reload_in and feedback_in come from the step
    // before
    parameter bit GIVEN = 1'b0
) (
    // The correlator and interval fields of the setup are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  csl_slot_setup_t         setup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    enable,
    input  csl_codegen_gen_t        gen_in,
    input  csl_word_sel_e           word_sel_in,
    // Read only by a step with GIVEN set
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    epoch_end_in,
    input  logic              [1:0] reload_in,
    input  logic              [1:0] feedback_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output csl_codegen_gen_t        gen_out,
    output csl_word_sel_e           word_sel_out,
    output csl_codegen_chip_t       chip_out,
    output logic                    epoch_end_ahead,
    output logic              [1:0] reload_ahead,
    output logic              [1:0] feedback_ahead
);

  logic             [                1:0] own;
  // Only the bit position inside a word is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [     CSL_CHIP_W-1:0] number;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [     CSL_CHIP_W-1:0] chip_next;
  logic                                   dual;
  logic                                   epoch_end;
  logic                                   word_end;
  logic             [                1:0] out_pilot;
  logic             [                1:0] out_data;
  csl_codegen_gen_t                       gen_stepped;
  logic             [CSL_SEC_INDEX_W-1:0] sec_pilot_next;
  logic             [CSL_SEC_INDEX_W-1:0] sec_data_next;

  // Chip ownership and generator chip number
  assign own[0] = !setup.mux || gen_in.chip[0];
  assign own[1] = !setup.mux || !gen_in.chip[0];
  assign number = setup.mux ? (gen_in.chip >> 1) : gen_in.chip;
  assign dual = setup.pilot_mem && setup.data_mem;
  assign word_end = dual ? (number[3:0] == 4'hF) : (number[4:0] == 5'h1F);
  assign chip_next = gen_in.chip + CSL_CHIP_W'(1);

  // A premasked setup keeps the increment off the chain of steps. Without
  // it we test chip + 1 == code_len bit by bit, with the carry into each bit
  // taken from the bit below, so neither an increment nor a decrement of
  // code_len sits ahead of the compare.
  if (GIVEN) begin : g_end_given
    assign epoch_end = epoch_end_in;
  end else if (PREMASKED) begin : g_last_given
    assign epoch_end = gen_in.chip == setup.code_len;
  end else begin : g_last_counted
    assign epoch_end = (gen_in.chip ^ setup.code_len) ==
        {gen_in.chip[CSL_CHIP_W-2:0] & ~setup.code_len[CSL_CHIP_W-2:0], 1'b1};
  end

  // LFSR outputs and steps
  for (genvar g = 0; g < 2; g++) begin : g_lfsr
    logic [CSL_LFSR_W-1:0] stage_mask;
    logic [CSL_LFSR_W-1:0] taps;
    logic [CSL_LFSR_W-1:0] init;
    logic [CSL_LFSR_W-1:0] top;
    logic [CSL_LFSR_W-1:0] state;
    logic [CSL_LFSR_W-1:0] stepped;
    logic                  feedback;
    logic                  short_reload;

    assign stage_mask = PREMASKED ? '1 : csl_codegen_stage_mask(setup.lfsr[g].stages);
    assign taps = setup.lfsr[g].taps & stage_mask;
    assign init = setup.lfsr[g].init & stage_mask;
    assign top = csl_codegen_stage_top(setup.lfsr[g].stages);
    assign state = gen_in.lfsr[g];

    assign out_pilot[g] = ^(state & setup.lfsr[g].mask_pilot & stage_mask);
    assign out_data[g] = ^(state & setup.lfsr[g].mask_data & stage_mask);

    if (GIVEN) begin : g_feedback_given
      assign feedback = feedback_in[g];
    end else begin : g_feedback_counted
      assign feedback = ^(state & taps);
    end

    always_comb begin
      if (setup.lfsr[g].galois) begin
        stepped = (state >> 1) ^ (state[0] ? taps : '0);
      end else begin
        stepped = (state >> 1) | (feedback ? top : '0);
      end
    end

    if (GIVEN) begin : g_reload_given
      assign short_reload = reload_in[g];
    end else begin : g_reload_counted
      assign short_reload = (setup.lfsr[g].short_len != '0) && (gen_in.left[g] == CSL_SHORT_W'(1));
    end

    // Reload of the next step, from compares on this step's count so that
    // the decrement stays off the next step's select
    logic left_one_next;

    always_comb begin
      if (!enable) begin
        left_one_next = gen_in.left[g] == CSL_SHORT_W'(1);
      end else if ((epoch_end && setup.lfsr[g].epoch_reset) || (own[g] && short_reload)) begin
        left_one_next = setup.lfsr[g].short_len == CSL_SHORT_W'(1);
      end else if (own[g]) begin
        left_one_next = gen_in.left[g] == CSL_SHORT_W'(2);
      end else begin
        left_one_next = gen_in.left[g] == CSL_SHORT_W'(1);
      end
    end

    assign reload_ahead[g] = (setup.lfsr[g].short_len != '0) && left_one_next;

    // Fibonacci feedback of the next step, beside this step's own so that
    // two parities do not run in a row. The top bit of a step is ORed in,
    // so it only flips the parity where the shifted state leaves it clear.
    logic feedback_stepped;

    assign feedback_stepped = (^((state >> 1) & taps)) ^
        (feedback && |(top & taps & ~(state >> 1)));

    always_comb begin
      if (!enable) begin
        feedback_ahead[g] = feedback;
      end else if ((epoch_end && setup.lfsr[g].epoch_reset) || (own[g] && short_reload)) begin
        feedback_ahead[g] = ^(init & taps);
      end else if (own[g]) begin
        feedback_ahead[g] = feedback_stepped;
      end else begin
        feedback_ahead[g] = feedback;
      end
    end

    always_comb begin
      gen_stepped.lfsr[g] = state;
      gen_stepped.left[g] = gen_in.left[g];

      if (own[g]) begin
        if (short_reload) begin
          gen_stepped.lfsr[g] = init;
          gen_stepped.left[g] = setup.lfsr[g].short_len;
        end else begin
          gen_stepped.lfsr[g] = stepped;
          gen_stepped.left[g] = gen_in.left[g] - CSL_SHORT_W'(1);
        end
      end

      // An epoch reload lands before the first own chip of the new epoch,
      // which is the same as loading at that chip.
      if (epoch_end && setup.lfsr[g].epoch_reset) begin
        gen_stepped.lfsr[g] = init;
        gen_stepped.left[g] = setup.lfsr[g].short_len;
      end
    end
  end

  // Secondary indices move at the epoch, or restart there after an alignment
  always_comb begin
    sec_pilot_next = '0;
    if ({1'b0, gen_in.sec_pilot} + 8'd1 < setup.sec_pilot_len) begin
      sec_pilot_next = gen_in.sec_pilot + CSL_SEC_INDEX_W'(1);
    end

    sec_data_next = '0;
    if ({1'b0, gen_in.sec_data} + 8'd1 < setup.sec_data_len) begin
      sec_data_next = gen_in.sec_data + CSL_SEC_INDEX_W'(1);
    end

    if (gen_in.sec_load) begin
      sec_pilot_next = gen_in.sec_load_index;
      sec_data_next  = gen_in.sec_load_index;
    end
  end

  assign gen_stepped.chip = epoch_end ? '0 : chip_next;
  assign gen_stepped.sec_pilot = epoch_end ? sec_pilot_next : gen_in.sec_pilot;
  assign gen_stepped.sec_data = epoch_end ? sec_data_next : gen_in.sec_data;
  assign gen_stepped.sec_load = gen_in.sec_load && !epoch_end;
  assign gen_stepped.sec_load_index = gen_in.sec_load_index;

  // Outputs
  assign gen_out = enable ? gen_stepped : gen_in;

  // Epoch end of the next step, valid for a premasked setup only
  always_comb begin
    if (!enable) begin
      epoch_end_ahead = epoch_end;
    end else if (epoch_end) begin
      epoch_end_ahead = setup.code_len == '0;
    end else begin
      epoch_end_ahead = chip_next == setup.code_len;
    end
  end

  always_comb begin
    word_sel_out = word_sel_in;
    if (enable) begin
      if (epoch_end) begin
        word_sel_out = CSL_WORD_FIRST;
      end else if (word_end && (!setup.mux || gen_in.chip[0])) begin
        word_sel_out = CSL_WORD_NEXT;
      end
    end
  end

  always_comb begin
    chip_out            = '0;
    chip_out.pilot_own  = own[0];
    chip_out.data_own   = own[1];
    chip_out.pilot_lfsr = out_pilot[0] ^ out_pilot[1];
    chip_out.data_lfsr  = out_data[0] ^ out_data[1];
    chip_out.pilot_sec  = (setup.sec_pilot_len != '0) && setup.sec_pilot[gen_in.sec_pilot];
    chip_out.data_sec   = (setup.sec_data_len != '0) && setup.sec_data[gen_in.sec_data];
    chip_out.word_bit   = dual ? {1'b0, number[3:0]} : number[4:0];
    chip_out.word_sel   = word_sel_in;
  end

endmodule
