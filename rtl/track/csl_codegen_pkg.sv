// Layout of the code generator state in ctx.codegen and its step helpers
package csl_codegen_pkg;
  import csl_pkg::*;

  // Window of finished chips, positions -2 to 8 around the block's first prompt chip
  localparam int unsigned CSL_CODEGEN_WINDOW = 11;
  localparam int unsigned CSL_CODEGEN_WINDOW_W = 4;
  // Window index of position 0
  localparam int unsigned CSL_CODEGEN_BEHIND = 2;

  // Generator steps per slot. Steady state needs at most six, but the arm slot
  // with its epoch on sample 0 fills positions 0 to 8 from scratch.
  localparam int unsigned CSL_CODEGEN_STEPS = 9;
  localparam int unsigned CSL_CODEGEN_STEPS_W = 4;
  localparam int unsigned CSL_CODEGEN_ADVANCE_W = 3;

  // A fetch is issued when the next chip is this close to the end of its word
  localparam int unsigned CSL_CODEGEN_FETCH_AHEAD = 8;

  localparam int unsigned CSL_CODEGEN_SPARE_W = 6;

  // Correlator offset in 1/32 chip, wide enough for a tap at +/-48 plus the
  // fraction top
  localparam int unsigned CSL_CODE_OFFSET_W = 8;
  typedef logic signed [CSL_CODE_OFFSET_W-1:0] csl_code_offset_t;

  typedef enum logic [1:0] {
    CSL_WORD_HELD  = 2'd0,
    CSL_WORD_NEXT  = 2'd1,
    CSL_WORD_FIRST = 2'd2
  } csl_word_sel_e;

  // Generator position, the part that steps chip by chip
  typedef struct packed {
    logic [1:0][CSL_LFSR_W-1:0]  lfsr;
    logic [1:0][CSL_SHORT_W-1:0] left;
    logic [CSL_CHIP_W-1:0]       chip;
    logic [CSL_SEC_INDEX_W-1:0]  sec_pilot;
    logic [CSL_SEC_INDEX_W-1:0]  sec_data;
    logic                        sec_load;
    logic [CSL_SEC_INDEX_W-1:0]  sec_load_index;
  } csl_codegen_gen_t;

  // All zero is a channel that has not reached its arm epoch. The interval
  // alignment flags live here because the context has no spare bits
  typedef struct packed {
    logic [CSL_CODEGEN_SPARE_W-1:0]     spare;
    logic                               aligned;
    logic                               align_pending;
    logic                               armed;
    logic [CSL_CODEGEN_ADVANCE_W-1:0]   advance;
    csl_codegen_gen_t                   gen;
    csl_chip_t [CSL_CODEGEN_WINDOW-1:0] window_pilot;
    csl_chip_t [CSL_CODEGEN_WINDOW-1:0] window_data;
    logic [CSL_CODE_DATA_W-1:0]         word;
    logic [CSL_CODE_DATA_W-1:0]         first_word;
  } csl_codegen_state_t;

  // One generated chip before the memory bits are known
  typedef struct packed {
    logic          pilot_own;
    logic          data_own;
    logic          pilot_lfsr;
    logic          data_lfsr;
    logic          pilot_sec;
    logic          data_sec;
    logic [4:0]    word_bit;
    csl_word_sel_e word_sel;
  } csl_codegen_chip_t;

  // Low n bits set
  function automatic logic [CSL_LFSR_W-1:0] csl_codegen_stage_mask(
      input logic [CSL_LFSR_STAGES_W-1:0] stages);
    logic [CSL_LFSR_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < CSL_LFSR_W; bit_index++) begin
      mask[bit_index] = CSL_LFSR_STAGES_W'(bit_index) < stages;
    end
    return mask;
  endfunction

  // Bit n-1 set
  function automatic logic [CSL_LFSR_W-1:0] csl_codegen_stage_top(
      input logic [CSL_LFSR_STAGES_W-1:0] stages);
    logic [CSL_LFSR_W-1:0] top;
    for (int unsigned bit_index = 0; bit_index < CSL_LFSR_W; bit_index++) begin
      top[bit_index] = CSL_LFSR_STAGES_W'(bit_index + 1) == stages;
    end
    return top;
  endfunction

endpackage
