// Operands of the loop filter sums, picked by the step in progress
module csl_loop_sum_select
  import csl_loop_pkg::*;
(
    input  csl_loop_sum_e                                 calc_sum_op,
    input  logic                                          calc_sum_third,
    input  logic          [                   63:0]       calc_sum_a,
    input  logic          [                   63:0]       calc_sum_v,
    input  logic          [                   63:0]       calc_sum_vc,
    input  logic          [CSL_LOOP_CALC_TERMS-1:0][63:0] calc_sum_term,
    input  logic          [                   63:0]       calc_sum_fs,
    input  logic          [                   63:0]       calc_sum_rs,
    input  logic          [                   63:0]       calc_sum_aid,
    input  logic          [                   63:0]       calc_sum_carry,
    input  logic          [                   31:0]       calc_sum_cycle_delta,
    output logic          [                   63:0]       sum_calc_a,
    output logic          [                   63:0]       sum_calc_b
);

  localparam logic [63:0] ROUND_HALF = 64'h0000_0000_8000_0000;

  always_comb begin
    sum_calc_a = '0;
    sum_calc_b = '0;
    unique case (calc_sum_op)
      SUM_A_KA: begin
        sum_calc_a = calc_sum_third ? calc_sum_a : '0;
        sum_calc_b = calc_sum_term[0];
      end
      SUM_A_KFA: begin
        sum_calc_a = calc_sum_a;
        sum_calc_b = calc_sum_term[1];
      end
      SUM_V_A, SUM_V_A_PCPC: begin
        sum_calc_a = calc_sum_v;
        sum_calc_b = calc_sum_a;
      end
      SUM_A_G: begin
        sum_calc_a = calc_sum_a;
        sum_calc_b = calc_sum_term[3];
      end
      SUM_V_KF, SUM_V_G: begin
        sum_calc_a = calc_sum_v;
        sum_calc_b = calc_sum_term[2];
      end
      SUM_V_KFF: begin
        sum_calc_a = calc_sum_v;
        sum_calc_b = calc_sum_term[3];
      end
      SUM_FS_KP: begin
        sum_calc_a = calc_sum_v;
        sum_calc_b = calc_sum_term[4];
      end
      SUM_FS_ROUND: begin
        sum_calc_a = calc_sum_fs;
        sum_calc_b = ROUND_HALF;
      end
      SUM_FS_PCPC: begin
        sum_calc_a = calc_sum_v;
        sum_calc_b = ROUND_HALF;
      end
      SUM_VC_KDI: begin
        sum_calc_a = calc_sum_vc;
        sum_calc_b = calc_sum_term[5];
      end
      SUM_RS_KDP: begin
        sum_calc_a = calc_sum_vc;
        sum_calc_b = calc_sum_term[6];
      end
      SUM_RS_ROUND: begin
        sum_calc_a = calc_sum_rs;
        sum_calc_b = ROUND_HALF;
      end
      SUM_AID_1, SUM_RATE, SUM_RATE_SPAN: begin
        sum_calc_a = calc_sum_term[0];
        sum_calc_b = calc_sum_term[1];
      end
      SUM_AID_2: begin
        sum_calc_a = calc_sum_aid;
        sum_calc_b = calc_sum_term[2];
      end
      SUM_AID_3: begin
        sum_calc_a = calc_sum_aid;
        sum_calc_b = calc_sum_term[3];
      end
      default: begin
        sum_calc_a = calc_sum_carry;
        sum_calc_b = 64'($signed(calc_sum_cycle_delta));
      end
    endcase
  end

endmodule
