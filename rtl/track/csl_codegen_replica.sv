// Replica chips of one block for a set of correlators: each correlator's
// position picks a window chip, and the BOC subcarrier sign at that position
// multiplies it. The six correlators and the eight shape taps each have an
// instance.
module csl_codegen_replica
  import csl_pkg::*;
  import csl_codegen_pkg::*;
#(
    parameter int unsigned CORRELATORS = CSL_CORRELATORS,
    // Set for each correlator that reads the data stream
    parameter logic [CORRELATORS-1:0] DATA = '0
) (
    input  logic             [         CSL_BOC_W-1:0]                        boc_log2,
    input  csl_code_pos_t    [ CSL_BLOCK_SAMPLES-1:0]                        code_pos,
    // Offsets in 1/32 chip, early ahead of prompt
    input  csl_code_offset_t [       CORRELATORS-1:0]                        offset,
    input  csl_chip_t        [CSL_CODEGEN_WINDOW-1:0]                        window_pilot,
    input  csl_chip_t        [CSL_CODEGEN_WINDOW-1:0]                        window_data,
    output csl_chip_t        [       CORRELATORS-1:0][CSL_BLOCK_SAMPLES-1:0] replica
);

  localparam int unsigned PADDED = 1 << CSL_CODEGEN_WINDOW_W;

  csl_chip_t [PADDED-1:0] padded_pilot;
  csl_chip_t [PADDED-1:0] padded_data;

  // Offsets within their limits keep the index within the window, and the
  // padding only answers a disabled tap
  always_comb begin
    padded_pilot = '0;
    padded_data  = '0;
    for (int unsigned index = 0; index < CSL_CODEGEN_WINDOW; index++) begin
      padded_pilot[index] = window_pilot[index];
      padded_data[index]  = window_data[index];
    end
  end

  for (genvar corr = 0; corr < CORRELATORS; corr++) begin : g_corr
    for (genvar sample = 0; sample < CSL_BLOCK_SAMPLES; sample ++) begin : g_sample
      // Bit 0 of the position is finer than any BOC half period
      /* verilator lint_off UNUSEDSIGNAL */
      csl_code_offset_t                            position;
      /* verilator lint_on UNUSEDSIGNAL */
      logic             [CSL_CODEGEN_WINDOW_W-1:0] index;
      csl_chip_t                                   chip;
      logic                                        boc_negative;

      // Fraction top plus offset spans -48 to 79, so the chip moves by -2 to +2
      assign position = csl_code_offset_t'({1'b0, code_pos[sample].frac_top}) + offset[corr];
      // Sum modulo 16, as the index stays within 0 to 10
      assign index = CSL_CODEGEN_WINDOW_W'(code_pos[sample].rel_chip) +
          CSL_CODEGEN_WINDOW_W'(position >>> CSL_FRAC_TOP_W) +
          CSL_CODEGEN_WINDOW_W'(CSL_CODEGEN_BEHIND);

      assign chip = DATA[corr] ? padded_data[index] : padded_pilot[index];

      always_comb begin
        case (boc_log2)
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
