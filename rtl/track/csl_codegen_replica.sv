// Replica chips of one block: each correlator's position picks a window chip,
// and the BOC subcarrier sign at that position multiplies it
module csl_codegen_replica
  import csl_pkg::*;
  import csl_codegen_pkg::*;
(
    // Only the offsets and the BOC ratio of the setup are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  csl_slot_setup_t                        setup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  csl_code_pos_t [ CSL_BLOCK_SAMPLES-1:0] code_pos,
    input  csl_chip_t     [CSL_CODEGEN_WINDOW-1:0] window_pilot,
    input  csl_chip_t     [CSL_CODEGEN_WINDOW-1:0] window_data,
    output csl_replica_t                           replica
);

  typedef logic signed [CSL_OFFSET_W+1:0] offset_t;

  localparam int unsigned PADDED = 1 << CSL_CODEGEN_WINDOW_W;

  offset_t [CSL_CORRELATORS-1:0] offset;
  csl_chip_t [PADDED-1:0] padded_pilot;
  csl_chip_t [PADDED-1:0] padded_data;

  // Window indices run from 0 to 8, so the padding is never read
  always_comb begin
    padded_pilot = '0;
    padded_data  = '0;
    for (int unsigned index = 0; index < CSL_CODEGEN_WINDOW; index++) begin
      padded_pilot[index] = window_pilot[index];
      padded_data[index]  = window_data[index];
    end
  end

  // Offsets in 1/32 chip, early ahead of prompt
  assign offset[CSL_CORR_VERY_EARLY] = offset_t'({1'b0, setup.offset_very_early});
  assign offset[CSL_CORR_EARLY] = offset_t'({1'b0, setup.offset_early});
  assign offset[CSL_CORR_PROMPT] = '0;
  assign offset[CSL_CORR_LATE] = -offset_t'({1'b0, setup.offset_early});
  assign offset[CSL_CORR_VERY_LATE] = -offset_t'({1'b0, setup.offset_very_early});
  assign offset[CSL_CORR_DATA] = '0;

  for (genvar corr = 0; corr < CSL_CORRELATORS; corr++) begin : g_corr
    for (genvar sample = 0; sample < CSL_BLOCK_SAMPLES; sample ++) begin : g_sample
      // Bit 0 of the position is finer than any BOC half period
      /* verilator lint_off UNUSEDSIGNAL */
      offset_t                              position;
      /* verilator lint_on UNUSEDSIGNAL */
      logic      [CSL_CODEGEN_WINDOW_W-1:0] index;
      csl_chip_t                            chip;
      logic                                 boc_negative;

      // Fraction top plus offset spans -16 to 47, so the chip moves by -1, 0 or +1
      assign position = offset_t'({1'b0, code_pos[sample].frac_top}) + offset[corr];
      // Sum modulo 16, as the index stays within 0 to 8
      assign index = CSL_CODEGEN_WINDOW_W'(code_pos[sample].rel_chip) +
          {{(CSL_CODEGEN_WINDOW_W - 2) {position[6]}}, position[6:5]} + CSL_CODEGEN_WINDOW_W'(1);

      assign chip = (corr == CSL_CORR_DATA) ? padded_data[index] : padded_pilot[index];

      always_comb begin
        case (setup.boc_log2)
          3'd1: boc_negative = position[4];
          3'd2: boc_negative = position[3];
          3'd3: boc_negative = position[2];
          3'd4: boc_negative = position[1];
          default: boc_negative = 1'b0;
        endcase
      end

      assign replica[corr][sample] = boc_negative ? -chip : chip;
    end
  end

endmodule
