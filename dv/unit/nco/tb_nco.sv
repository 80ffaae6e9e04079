// Flat ports around csl_nco_stage for the C++ testbench
module tb_nco
  import csl_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         in_valid,
    input  logic [                                    CSL_CHANNEL_W-1:0] in_channel,
    input  logic [                                                  2:0] in_state,
    input  logic                                                         in_strobe_valid,
    input  logic [                               CSL_SAMPLE_INDEX_W-1:0] in_strobe_sample,
    input  logic [                                      CSL_PHASE_W-1:0] in_carr_phase,
    input  logic [                                       CSL_FREQ_W-1:0] in_carr_freq,
    input  logic [                                     CSL_CYCLES_W-1:0] in_carr_cycles,
    input  logic [                                       CSL_FRAC_W-1:0] in_code_frac,
    input  logic [                                       CSL_CHIP_W-1:0] in_code_chip,
    input  logic [                                       CSL_RATE_W-1:0] in_code_rate,
    input  logic [                                      CSL_EPOCH_W-1:0] in_epoch_count,
    input  logic                                                         in_epoch_at_first,
    input  logic [                                       CSL_CHIP_W-1:0] in_code_len,
    input  logic [                                      CSL_PHASE_W-1:0] in_start_phase,
    output logic                                                         out_valid,
    output logic [                                    CSL_CHANNEL_W-1:0] out_channel,
    output logic [                                                  2:0] out_state,
    output logic [               CSL_BLOCK_SAMPLES*CSL_CARR_TABLE_W-1:0] out_carr_index,
    output logic [CSL_BLOCK_SAMPLES*(CSL_REL_CHIP_W+CSL_FRAC_TOP_W)-1:0] out_code_pos,
    output logic                                                         out_epoch_valid,
    output logic [                               CSL_SAMPLE_INDEX_W-1:0] out_epoch_sample,
    output logic [                                      CSL_PHASE_W-1:0] out_epoch_phase,
    output logic [                                      CSL_PHASE_W-1:0] out_meas_carr_phase,
    output logic [                                     CSL_CYCLES_W-1:0] out_meas_carr_cycles,
    output logic [                                       CSL_FRAC_W-1:0] out_meas_code_frac,
    output logic [                                       CSL_CHIP_W-1:0] out_meas_code_chip,
    output logic [                                      CSL_EPOCH_W-1:0] out_meas_epoch_count,
    output logic [                                      CSL_PHASE_W-1:0] out_carr_phase,
    output logic [                                       CSL_FREQ_W-1:0] out_carr_freq,
    output logic [                                     CSL_CYCLES_W-1:0] out_carr_cycles,
    output logic [                                       CSL_FRAC_W-1:0] out_code_frac,
    output logic [                                       CSL_CHIP_W-1:0] out_code_chip,
    output logic [                                       CSL_RATE_W-1:0] out_code_rate,
    output logic [                                      CSL_EPOCH_W-1:0] out_epoch_count,
    output logic                                                         out_epoch_at_first,
    output logic [                                      CSL_PHASE_W-1:0] out_start_phase,
    output logic [                                       CSL_CHIP_W-1:0] out_code_len
);

  csl_slot_t slot_in;
  // The test reads only the fields it drives or checks
  /* verilator lint_off UNUSEDSIGNAL */
  csl_slot_t slot_out;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    slot_in                    = '0;
    slot_in.valid              = in_valid;
    slot_in.channel            = in_channel;
    slot_in.state              = csl_ch_state_e'(in_state);
    slot_in.strobe.valid       = in_strobe_valid;
    slot_in.strobe.sample      = in_strobe_sample;
    slot_in.ctx.carr_phase     = in_carr_phase;
    slot_in.ctx.carr_freq      = in_carr_freq;
    slot_in.ctx.carr_cycles    = in_carr_cycles;
    slot_in.ctx.code_frac      = in_code_frac;
    slot_in.ctx.code_chip      = in_code_chip;
    slot_in.ctx.code_rate      = in_code_rate;
    slot_in.ctx.epoch_count    = in_epoch_count;
    slot_in.ctx.epoch_at_first = in_epoch_at_first;
    slot_in.ctx.start_phase    = in_start_phase;
    slot_in.setup.code_len     = in_code_len;
  end

  csl_nco_stage u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_in (slot_in),
      .slot_out(slot_out)
  );

  assign out_valid            = slot_out.valid;
  assign out_channel          = slot_out.channel;
  assign out_state            = slot_out.state;
  assign out_carr_index       = slot_out.nco.carr_index;
  assign out_code_pos         = slot_out.nco.code_pos;
  assign out_epoch_valid      = slot_out.nco.epoch_valid;
  assign out_epoch_sample     = slot_out.nco.epoch_sample;
  assign out_epoch_phase      = slot_out.nco.epoch_phase;
  assign out_meas_carr_phase  = slot_out.nco.meas_carr_phase;
  assign out_meas_carr_cycles = slot_out.nco.meas_carr_cycles;
  assign out_meas_code_frac   = slot_out.nco.meas_code_frac;
  assign out_meas_code_chip   = slot_out.nco.meas_code_chip;
  assign out_meas_epoch_count = slot_out.nco.meas_epoch_count;
  assign out_carr_phase       = slot_out.ctx.carr_phase;
  assign out_carr_freq        = slot_out.ctx.carr_freq;
  assign out_carr_cycles      = slot_out.ctx.carr_cycles;
  assign out_code_frac        = slot_out.ctx.code_frac;
  assign out_code_chip        = slot_out.ctx.code_chip;
  assign out_code_rate        = slot_out.ctx.code_rate;
  assign out_epoch_count      = slot_out.ctx.epoch_count;
  assign out_epoch_at_first   = slot_out.ctx.epoch_at_first;
  assign out_start_phase      = slot_out.ctx.start_phase;
  assign out_code_len         = slot_out.setup.code_len;

endmodule
