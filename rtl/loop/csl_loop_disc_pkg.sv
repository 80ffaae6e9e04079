// Request, result and leading-one length of the loop unit's discriminator datapath
package csl_loop_disc_pkg;
  import csl_pkg::*;

  typedef enum logic [1:0] {
    CSL_DISC_ATAN2  = 2'd0,
    CSL_DISC_COSTAS = 2'd1,
    CSL_DISC_NBDPD  = 2'd2
  } csl_carr_disc_e;

  typedef struct packed {
    csl_sum_t [CSL_CORRELATORS-1:0] sums;
    logic signed [31:0]             prev_i;
    logic signed [31:0]             prev_q;
    logic                           prev_valid;
    logic [31:0]                    rotate;
    csl_carr_disc_e                 carr_disc;
    logic                           carr_data;
    logic                           fll_data;
    logic                           dll_wide;
  } csl_disc_in_t;

  typedef struct packed {
    logic signed [15:0] phase_err;
    logic signed [15:0] freq_err;
    logic signed [15:0] code_err;
    logic               boc_false_lock;
    logic signed [31:0] prompt_i;
    logic signed [31:0] prompt_q;
    logic [31:0]        prompt_power;
  } csl_disc_out_t;

  // Errors that the loop filters take
  typedef struct packed {
    logic signed [15:0] phase_err;
    logic signed [15:0] freq_err;
    logic signed [15:0] code_err;
  } csl_disc_err_t;

  // Leading-one length of a 48-bit value
  localparam int unsigned CSL_LOOP_BITLEN_W = 6;

  // Position of the leading one plus one, 0 for a zero value
  function automatic logic [CSL_LOOP_BITLEN_W-1:0] csl_loop_bitlen(input logic [47:0] value);
    csl_loop_bitlen = '0;
    for (int b = 0; b < 48; b++) begin
      if (value[b]) csl_loop_bitlen = CSL_LOOP_BITLEN_W'(b + 1);
    end
  endfunction

endpackage
