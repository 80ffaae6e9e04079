// Assertions on csl_nco_stage, bound to every instance
module csl_nco_chk
  import csl_pkg::*;
(
    input logic      clk,
    // The assertions sample the reset that the design uses asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only a few fields of each slot are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_slot_t slot_in,
    input csl_slot_t slot_out
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic logic running_state(input logic valid, input csl_ch_state_e state);
    return valid && csl_ch_started(state);
  endfunction

  logic [CSL_BLOCK_SAMPLES-1:0] rel_in_range;

  always_comb begin
    for (int unsigned sample = 0; sample < CSL_BLOCK_SAMPLES; sample ++) begin
      rel_in_range[sample] = slot_out.nco.code_pos[sample].rel_chip <= CSL_REL_CHIP_W'(6);
    end
  end

  // Input limits
  rate_limit :
  assert property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_in.valid, slot_in.state
  ) |-> slot_in.ctx.code_rate <= CSL_RATE_MAX);

  chip_below_len :
  assert property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_in.valid, slot_in.state
  ) |-> slot_in.ctx.code_chip < slot_in.setup.code_len);

  len_at_least_min :
  assert property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_in.valid, slot_in.state
  ) |-> slot_in.setup.code_len >= CSL_CHIP_W'(CSL_CODE_LEN_MIN));

  // Fixed latency, one slot per cycle
  latency_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_in.valid |-> ##CSL_NCO_LATENCY slot_out.valid);

  no_slot_from_nowhere :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid |-> $past(
      slot_in.valid, CSL_NCO_LATENCY
  ));

  // Results
  idle_states_have_no_results :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid && !running_state(
      slot_out.valid, slot_out.state
  ) |-> slot_out.nco == '0);

  next_chip_below_len :
  assert property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_out.valid, slot_out.state
  ) |-> slot_out.ctx.code_chip < slot_out.setup.code_len);

  rel_chip_at_most_six :
  assert property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_out.valid, slot_out.state
  ) |-> &rel_in_range);

  epoch_count_zero_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_out.valid, slot_out.state
  ) && slot_out.state == CSL_CH_WAIT_EPOCH |-> slot_out.ctx.epoch_count == '0 &&
      slot_out.nco.meas_epoch_count == '0);

  epoch_at_first_is_sample_zero :
  assert property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_out.valid, slot_out.state
  ) && slot_out.nco.epoch_valid &&
      slot_out.nco.epoch_sample == '0 |-> slot_out.nco.code_pos[0].rel_chip == '0);


  // Test plan cover points
  cov_epoch_first_sample :
  cover property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_out.valid, slot_out.state
  ) && slot_out.nco.epoch_valid && slot_out.nco.epoch_sample == '0);

  cov_epoch_last_sample :
  cover property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_out.valid, slot_out.state
  ) && slot_out.nco.epoch_valid && slot_out.nco.epoch_sample == '1);

  cov_strobe_on_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) running_state(
      slot_out.valid, slot_out.state
  ) && slot_out.strobe.valid && slot_out.nco.epoch_valid &&
      slot_out.nco.epoch_sample == slot_out.strobe.sample);

endmodule

bind csl_nco_stage csl_nco_chk u_csl_nco_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .slot_in (slot_in),
    .slot_out(slot_out)
);
