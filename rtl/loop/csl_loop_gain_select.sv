// Gain products of the loop filters: which error and which coefficient word
// the multiplier takes at each issue of the normal and the PCPC batch
module csl_loop_gain_select
  import csl_loop_pkg::*;
(
    input  logic                   calc_gain_pcpc,
    input  logic            [ 2:0] calc_gain_issue,
    input  csl_loop_setup_t        calc_gain_setup,
    input  logic signed     [15:0] calc_gain_e_p,
    input  logic signed     [15:0] calc_gain_e_f,
    input  logic signed     [15:0] calc_gain_e_c,
    input  logic signed     [15:0] calc_gain_g,
    output logic signed     [16:0] gain_calc_a,
    output logic signed     [16:0] gain_calc_b,
    output logic            [ 5:0] gain_calc_shift
);

  function automatic logic signed [16:0] gain_operand(input logic [9:0] mantissa);
    return $signed({7'b0, mantissa});
  endfunction

  function automatic logic signed [16:0] error_operand(input logic signed [15:0] error);
    return 17'(error);
  endfunction

  always_comb begin
    gain_calc_a     = '0;
    gain_calc_b     = '0;
    gain_calc_shift = '0;
    unique case (calc_gain_issue)
      3'd0: begin
        if (calc_gain_pcpc) begin
          gain_calc_a     = error_operand(calc_gain_e_p);
          gain_calc_b     = gain_operand(calc_gain_setup.k2.mantissa);
          gain_calc_shift = calc_gain_setup.k2.shift;
        end else begin
          gain_calc_a     = calc_gain_setup.third ? error_operand(calc_gain_e_p) : '0;
          gain_calc_b     = gain_operand(calc_gain_setup.ka.mantissa);
          gain_calc_shift = calc_gain_setup.ka.shift;
        end
      end
      3'd1: begin
        if (calc_gain_pcpc) begin
          gain_calc_a     = error_operand(calc_gain_e_p);
          gain_calc_b     = gain_operand(calc_gain_setup.k1.mantissa);
          gain_calc_shift = calc_gain_setup.k1.shift;
        end else begin
          gain_calc_a     = calc_gain_setup.third ? error_operand(calc_gain_e_f) : '0;
          gain_calc_b     = gain_operand(calc_gain_setup.kfa.mantissa);
          gain_calc_shift = calc_gain_setup.kfa.shift;
        end
      end
      3'd2: begin
        if (calc_gain_pcpc) begin
          gain_calc_a     = 17'(calc_gain_g);
          gain_calc_b     = gain_operand(calc_gain_setup.kff.mantissa);
          gain_calc_shift = calc_gain_setup.kff.shift;
        end else begin
          gain_calc_a     = error_operand(calc_gain_e_p);
          gain_calc_b     = gain_operand(calc_gain_setup.kf.mantissa);
          gain_calc_shift = calc_gain_setup.kf.shift;
        end
      end
      3'd3: begin
        if (calc_gain_pcpc) begin
          gain_calc_a     = 17'(calc_gain_g);
          gain_calc_b     = gain_operand(calc_gain_setup.kfa.mantissa);
          gain_calc_shift = calc_gain_setup.kfa.shift;
        end else begin
          gain_calc_a     = error_operand(calc_gain_e_f);
          gain_calc_b     = gain_operand(calc_gain_setup.kff.mantissa);
          gain_calc_shift = calc_gain_setup.kff.shift;
        end
      end
      3'd4: begin
        gain_calc_a     = error_operand(calc_gain_e_p);
        gain_calc_b     = gain_operand(calc_gain_setup.kp.mantissa);
        gain_calc_shift = calc_gain_setup.kp.shift;
      end
      3'd5: begin
        gain_calc_a     = error_operand(calc_gain_e_c);
        gain_calc_b     = gain_operand(calc_gain_setup.kdi.mantissa);
        gain_calc_shift = calc_gain_setup.kdi.shift;
      end
      default: begin
        gain_calc_a     = error_operand(calc_gain_e_c);
        gain_calc_b     = gain_operand(calc_gain_setup.kdp.mantissa);
        gain_calc_shift = calc_gain_setup.kdp.shift;
      end
    endcase
  end

  // Setup fields that the other steps read
  logic unused_setup;
  assign unused_setup = ^{calc_gain_setup.carr_en, calc_gain_setup.code_en, calc_gain_setup.fll_en,
                          calc_gain_setup.carr_disc, calc_gain_setup.carr_data,
                          calc_gain_setup.fll_data, calc_gain_setup.dll_wide, calc_gain_setup.pcpc,
                          calc_gain_setup.aid_en, calc_gain_setup.cn0_log2,
                          calc_gain_setup.pli_shift, calc_gain_setup.lock_thr,
                          calc_gain_setup.jump_thr, calc_gain_setup.cn0_offset,
                          calc_gain_setup.aid_ratio, calc_gain_setup.h2_shift,
                          calc_gain_setup.reserved};

endmodule
