// Carrier and code loop filters for one dump at a time.
// A start pulse brings the channel's state, its setup, the discriminator
// outputs and the PCPC terms worked out beforehand. The steps run either the
// FLL-assisted PLL or the PCPC filters H1 to H4, then the carrier-aided DLL,
// and for PCPC the residual to publish. A done pulse returns the new state.
module csl_loop_calc
  import csl_pkg::*;
  import csl_loop_pkg::*;
  import csl_loop_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                           seq_calc_start,
    input csl_loop_state_t                                seq_calc_state,
    input csl_loop_setup_t                                seq_calc_setup,
    input csl_disc_err_t                                  seq_calc_disc,
    input logic            [              CSL_FREQ_W-1:0] seq_calc_carr_freq,
    input logic            [              CSL_RATE_W-1:0] seq_calc_code_rate,
    input logic                                           seq_calc_freq_committed,
    input logic            [      CSL_SAMPLE_COUNT_W-1:0] seq_calc_boundary,
    input logic            [       CSL_BLOCK_INDEX_W-1:0] seq_calc_target,
    input logic                                           seq_calc_exit,
    input logic                                           seq_calc_length_valid,
    input logic            [CSL_LOOP_RECIP_DIVISOR_W-1:0] seq_calc_length,
    input logic            [        CSL_LOOP_RECIP_W-1:0] seq_calc_recip,
    input logic            [                        31:0] seq_calc_corr,
    input logic                                           seq_calc_carry_valid,
    input logic            [                        63:0] seq_calc_carry,

    output logic                                        calc_seq_done,
    output csl_loop_state_t                             calc_seq_state,
    output logic            [           CSL_FREQ_W-1:0] calc_seq_carr_freq,
    output logic                                        calc_seq_carr_valid,
    output logic            [           CSL_RATE_W-1:0] calc_seq_code_rate,
    output logic                                        calc_seq_code_valid,
    output logic                                        calc_seq_step_valid,
    output logic            [CSL_LOOP_CYCLE_STEP_W-1:0] calc_seq_cycle_step,
    output logic            [          CSL_PHASE_W-1:0] calc_seq_phase_step,
    output logic            [          CSL_PHASE_W-1:0] calc_seq_residual_phase,
    output logic            [           CSL_FREQ_W-1:0] calc_seq_residual_rate,
    output logic            [                     15:0] calc_seq_flags
);

  localparam int unsigned TERMS = CSL_LOOP_CALC_TERMS;
  localparam int unsigned TAG_W = 3;

  typedef enum logic [4:0] {
    CALC_IDLE,
    CALC_MUL,
    CALC_CARR,
    CALC_ADD,
    CALC_RAW,
    CALC_H1_DIFF,
    CALC_H1,
    CALC_H2_DIFF,
    CALC_H2_SHIFT,
    CALC_H2,
    CALC_H3_OMEGA,
    CALC_H4_OMEGA,
    CALC_H4_THETA,
    CALC_PCPC_CARR,
    CALC_CODE,
    CALC_AID_DIFF,
    CALC_RATE_SUM,
    CALC_RATE_SAT,
    CALC_RESIDUAL_RATE,
    CALC_RESIDUAL_PHASE,
    CALC_CYCLE_DELTA,
    CALC_FINISH,
    CALC_DONE
  } calc_state_e;

  typedef enum logic [2:0] {
    BATCH_LOOP,
    BATCH_PCPC,
    BATCH_AID,
    BATCH_RATE,
    BATCH_SPAN
  } batch_e;

  calc_state_e                                          state;
  csl_loop_sum_e                                        add_op;
  batch_e                                               batch;
  logic            [                   TAG_W-1:0]       mul_issue;
  logic            [                   TAG_W-1:0]       mul_count;
  logic            [                     TAG_W:0]       mul_pending;

  // Working values
  csl_loop_state_t                                      st;
  csl_loop_setup_t                                      setup;
  logic signed     [                        15:0]       e_p;
  logic signed     [                        15:0]       e_f;
  logic signed     [                        15:0]       e_c;
  logic            [              CSL_FREQ_W-1:0]       carr_freq;
  logic            [              CSL_RATE_W-1:0]       code_rate;
  logic            [      CSL_SAMPLE_COUNT_W-1:0]       boundary;
  logic            [       CSL_BLOCK_INDEX_W-1:0]       target;
  logic                                                 pcpc;
  logic                                                 pcpc_exit;
  logic                                                 filter_carr;
  logic                                                 filter_code;
  logic                                                 post_carr;
  logic                                                 length_valid;
  logic            [CSL_LOOP_RECIP_DIVISOR_W-1:0]       length;
  logic            [        CSL_LOOP_RECIP_W-1:0]       recip;
  logic            [                        31:0]       corr;
  logic                                                 carry_valid;
  logic            [                        63:0]       carry;
  logic            [                   TERMS-1:0][63:0] term;
  logic            [                        63:0]       fs;
  logic            [                        63:0]       rs;
  logic            [                        63:0]       aid_sum;
  logic            [                        63:0]       rate_sum;
  logic            [                        63:0]       span_sum;
  logic            [                        63:0]       cycles_sum;
  logic            [              CSL_FREQ_W-1:0]       f_new;
  logic signed     [                        31:0]       carr_delta;
  logic signed     [                        33:0]       code_sum;
  logic            [              CSL_RATE_W-1:0]       r_new;
  logic            [                        32:0]       rate_clamp;
  logic            [              CSL_RATE_W-1:0]       rate_limit;
  logic            [                        31:0]       raw;
  logic            [                        31:0]       raw_diff;
  logic            [                        31:0]       h1;
  logic signed     [                        32:0]       h2_diff;
  logic            [                        31:0]       h2_step;
  logic            [                        31:0]       theta_sum;
  logic            [                        31:0]       residual_rate;
  logic signed     [                        31:0]       residual_span;
  logic            [                        31:0]       residual_phase;
  logic            [                        31:0]       cycle_delta;

  // Multiplier
  logic                                                 gain_pcpc;
  logic signed     [                        16:0]       gain_a;
  logic signed     [                        16:0]       gain_b;
  logic            [                         5:0]       gain_shift;
  logic                                                 mul_valid;
  logic signed     [                        16:0]       mul_a;
  logic signed     [                        16:0]       mul_b;
  logic            [                         5:0]       mul_shift;
  logic                                                 mul_result_valid;
  logic            [                        63:0]       mul_result;
  logic            [                   TAG_W-1:0]       mul_result_tag;

  // Adder
  logic            [                        63:0]       add_a;
  logic            [                        63:0]       add_b;
  logic                                                 add_cin;
  logic                                                 add_run;
  logic                                                 add_done;
  logic            [                        63:0]       add_sum;

  // Gain products of the filter batches
  csl_loop_gain_select u_gain (
      .calc_gain_pcpc (gain_pcpc),
      .calc_gain_issue(mul_issue),
      .calc_gain_setup(setup),
      .calc_gain_e_p  (e_p),
      .calc_gain_e_f  (e_f),
      .calc_gain_e_c  (e_c),
      .calc_gain_g    (st.g[31:16]),
      .gain_calc_a    (gain_a),
      .gain_calc_b    (gain_b),
      .gain_calc_shift(gain_shift)
  );

  assign gain_pcpc = (batch == BATCH_PCPC);

  // Multiply operands per batch
  always_comb begin
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = '0;
    unique case (batch)
      BATCH_LOOP, BATCH_PCPC: begin
        mul_a     = gain_a;
        mul_b     = gain_b;
        mul_shift = gain_shift;
      end
      BATCH_AID: begin
        unique case (mul_issue)
          3'd0: begin
            mul_a = $signed({1'b0, carr_delta[15:0]});
            mul_b = $signed({1'b0, setup.aid_ratio[15:0]});
          end
          3'd1: begin
            mul_a     = 17'($signed(carr_delta[31:16]));
            mul_b     = $signed({1'b0, setup.aid_ratio[15:0]});
            mul_shift = 6'd16;
          end
          3'd2: begin
            mul_a     = $signed({1'b0, carr_delta[15:0]});
            mul_b     = $signed({9'b0, setup.aid_ratio[23:16]});
            mul_shift = 6'd16;
          end
          default: begin
            mul_a     = 17'($signed(carr_delta[31:16]));
            mul_b     = $signed({9'b0, setup.aid_ratio[23:16]});
            mul_shift = 6'd32;
          end
        endcase
      end
      BATCH_RATE: begin
        mul_b = $signed({1'b0, recip});
        if (mul_issue == 3'd0) begin
          mul_a = $signed({1'b0, st.omega[15:0]});
        end else begin
          mul_a     = 17'($signed(st.omega[31:16]));
          mul_shift = 6'd16;
        end
      end
      default: begin
        mul_a = $signed(residual_rate[16:0]);
        if (mul_issue == 3'd0) begin
          mul_b = $signed({1'b0, residual_span[15:0]});
        end else begin
          mul_b     = 17'($signed(residual_span[31:16]));
          mul_shift = 6'd16;
        end
      end
    endcase
  end

  csl_loop_mul #(
      .TAG_W(TAG_W)
  ) u_mul (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_mul_valid(mul_valid),
      .seq_mul_a    (mul_a),
      .seq_mul_b    (mul_b),
      .seq_mul_shift(mul_shift),
      .seq_mul_tag  (mul_issue),
      .mul_seq_valid(mul_result_valid),
      .mul_seq_term (mul_result),
      .mul_seq_tag  (mul_result_tag)
  );

  assign mul_valid = (state == CALC_MUL) && (mul_issue < mul_count);

  // Adder operands
  csl_loop_sum_select u_sum (
      .calc_sum_op         (add_op),
      .calc_sum_third      (setup.third),
      .calc_sum_a          (st.a),
      .calc_sum_v          (st.v),
      .calc_sum_vc         (st.vc),
      .calc_sum_term       (term),
      .calc_sum_fs         (fs),
      .calc_sum_rs         (rs),
      .calc_sum_aid        (aid_sum),
      .calc_sum_carry      (carry),
      .calc_sum_cycle_delta(cycle_delta),
      .sum_calc_a          (add_a),
      .sum_calc_b          (add_b)
  );

  assign add_cin = 1'b0;

  assign add_run = (state == CALC_ADD);

  csl_loop_add u_add (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_add_run (add_run),
      .seq_add_a   (add_a),
      .seq_add_b   (add_b),
      .seq_add_cin (add_cin),
      .add_seq_done(add_done),
      .add_seq_sum (add_sum)
  );

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= CALC_IDLE;
      add_op        <= SUM_A_KA;
      batch         <= BATCH_LOOP;
      mul_issue     <= '0;
      mul_count     <= '0;
      mul_pending   <= '0;
      calc_seq_done <= 1'b0;
    end else begin
      calc_seq_done <= 1'b0;

      if (mul_valid && !mul_result_valid) begin
        mul_pending <= mul_pending + 1'b1;
      end else if (!mul_valid && mul_result_valid) begin
        mul_pending <= mul_pending - 1'b1;
      end
      if (mul_valid) mul_issue <= mul_issue + 1'b1;

      unique case (state)
        CALC_IDLE: begin
          if (seq_calc_start) begin
            if (seq_calc_setup.pcpc) begin
              state <= CALC_RAW;
            end else begin
              batch     <= BATCH_LOOP;
              mul_issue <= '0;
              mul_count <= 3'd7;
              state     <= CALC_MUL;
            end
          end
        end

        CALC_MUL: begin
          if (mul_issue == mul_count && mul_pending == '0 && !mul_result_valid) begin
            unique case (batch)
              BATCH_LOOP: state <= CALC_CARR;
              BATCH_PCPC: state <= CALC_H3_OMEGA;
              BATCH_AID: begin
                add_op <= SUM_AID_1;
                state  <= CALC_ADD;
              end
              BATCH_RATE: begin
                add_op <= SUM_RATE;
                state  <= CALC_ADD;
              end
              default: begin
                add_op <= SUM_RATE_SPAN;
                state  <= CALC_ADD;
              end
            endcase
          end
        end

        CALC_CARR: begin
          if (filter_carr) begin
            add_op <= SUM_A_KA;
            state  <= CALC_ADD;
          end else begin
            state <= CALC_CODE;
          end
        end

        CALC_ADD: begin
          if (add_done) begin
            unique case (add_op)
              SUM_A_KA: add_op <= SUM_A_KFA;
              SUM_A_KFA: add_op <= SUM_V_A;
              SUM_V_A: add_op <= SUM_V_KF;
              SUM_V_KF: add_op <= SUM_V_KFF;
              SUM_V_KFF: add_op <= SUM_FS_KP;
              SUM_FS_KP: add_op <= SUM_FS_ROUND;
              SUM_A_G: add_op <= SUM_V_A_PCPC;
              SUM_V_A_PCPC: add_op <= SUM_V_G;
              SUM_V_G: add_op <= SUM_FS_PCPC;
              SUM_FS_ROUND, SUM_FS_PCPC: state <= CALC_CODE;
              SUM_VC_KDI: add_op <= SUM_RS_KDP;
              SUM_RS_KDP: add_op <= SUM_RS_ROUND;
              SUM_RS_ROUND: state <= CALC_AID_DIFF;
              SUM_AID_1: add_op <= SUM_AID_2;
              SUM_AID_2: add_op <= SUM_AID_3;
              SUM_AID_3: state <= CALC_RATE_SUM;
              SUM_RATE: state <= CALC_RESIDUAL_RATE;
              SUM_RATE_SPAN: state <= CALC_RESIDUAL_PHASE;
              default: state <= CALC_FINISH;
            endcase
          end
        end

        CALC_RAW: state <= CALC_H1_DIFF;
        CALC_H1_DIFF: state <= CALC_H1;
        CALC_H1: state <= CALC_H2_DIFF;
        CALC_H2_DIFF: state <= CALC_H2_SHIFT;
        CALC_H2_SHIFT: state <= CALC_H2;

        CALC_H2: begin
          batch     <= BATCH_PCPC;
          mul_issue <= '0;
          mul_count <= 3'd7;
          state     <= CALC_MUL;
        end

        CALC_H3_OMEGA: state <= CALC_H4_OMEGA;
        CALC_H4_OMEGA: state <= CALC_H4_THETA;
        CALC_H4_THETA: state <= CALC_PCPC_CARR;

        CALC_PCPC_CARR: begin
          if (filter_carr) begin
            add_op <= SUM_A_G;
            state  <= CALC_ADD;
          end else begin
            state <= CALC_CODE;
          end
        end

        CALC_CODE: begin
          if (filter_code) begin
            add_op <= SUM_VC_KDI;
            state  <= CALC_ADD;
          end else begin
            state <= pcpc ? CALC_RATE_SAT : CALC_FINISH;
          end
        end

        CALC_AID_DIFF: begin
          if (setup.aid_en) begin
            batch     <= BATCH_AID;
            mul_issue <= '0;
            mul_count <= 3'd4;
            state     <= CALC_MUL;
          end else begin
            state <= CALC_RATE_SUM;
          end
        end

        CALC_RATE_SUM: state <= CALC_RATE_SAT;

        CALC_RATE_SAT: begin
          if (pcpc) begin
            batch     <= BATCH_RATE;
            mul_issue <= '0;
            mul_count <= 3'd2;
            state     <= CALC_MUL;
          end else begin
            state <= CALC_FINISH;
          end
        end

        CALC_RESIDUAL_RATE: begin
          batch     <= BATCH_SPAN;
          mul_issue <= '0;
          mul_count <= 3'd2;
          state     <= CALC_MUL;
        end

        CALC_RESIDUAL_PHASE: state <= CALC_CYCLE_DELTA;

        CALC_CYCLE_DELTA: begin
          add_op <= SUM_CYCLES;
          state  <= CALC_ADD;
        end

        CALC_FINISH: begin
          calc_seq_done <= 1'b1;
          state         <= CALC_DONE;
        end

        default: state <= CALC_IDLE;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (mul_result_valid) term[mul_result_tag] <= mul_result;

    unique case (state)
      CALC_IDLE: begin
        if (seq_calc_start) begin
          st           <= seq_calc_state;
          setup        <= seq_calc_setup;
          e_p          <= seq_calc_disc.phase_err;
          e_f          <= seq_calc_setup.fll_en ? seq_calc_disc.freq_err : '0;
          e_c          <= seq_calc_disc.code_err;
          carr_freq    <= seq_calc_carr_freq;
          code_rate    <= seq_calc_code_rate;
          boundary     <= seq_calc_boundary;
          target       <= seq_calc_target;
          pcpc         <= seq_calc_setup.pcpc;
          pcpc_exit    <= seq_calc_exit;
          filter_carr  <= seq_calc_setup.carr_en && !seq_calc_freq_committed && !seq_calc_exit;
          filter_code  <= seq_calc_setup.code_en && !seq_calc_freq_committed;
          post_carr    <= seq_calc_setup.carr_en && (seq_calc_exit || !seq_calc_freq_committed);
          length_valid <= seq_calc_length_valid;
          length       <= seq_calc_length;
          recip        <= seq_calc_recip;
          corr         <= seq_calc_corr;
          carry_valid  <= seq_calc_carry_valid;
          carry        <= seq_calc_carry;
          code_sum     <= '0;
          aid_sum      <= '0;
          cycles_sum   <= '0;
          f_new        <= seq_calc_carr_freq;
          r_new        <= seq_calc_code_rate;
          rate_limit   <= (rate_clamp > 33'(CSL_RATE_MAX)) ? CSL_RATE_MAX : rate_clamp[31:0];
        end
      end

      CALC_CARR: begin
        if (!filter_carr) begin
          st.v  <= {carr_freq, 32'h0};
          st.a  <= '0;
          f_new <= carr_freq;
        end
      end

      CALC_ADD: begin
        if (add_done) begin
          unique case (add_op)
            SUM_A_KA, SUM_A_KFA, SUM_A_G: st.a <= add_sum;
            SUM_V_A, SUM_V_KF, SUM_V_KFF, SUM_V_A_PCPC, SUM_V_G: st.v <= add_sum;
            SUM_FS_KP: fs <= add_sum;
            SUM_FS_ROUND, SUM_FS_PCPC: f_new <= add_sum[63:32];
            SUM_VC_KDI: st.vc <= add_sum;
            SUM_RS_KDP, SUM_RS_ROUND: rs <= add_sum;
            SUM_AID_1, SUM_AID_2, SUM_AID_3: aid_sum <= add_sum;
            SUM_RATE: rate_sum <= add_sum;
            SUM_RATE_SPAN: span_sum <= add_sum;
            default: cycles_sum <= add_sum;
          endcase
        end
      end

      // PCPC H1 and H2
      CALC_RAW: raw <= st.theta + {e_p, 16'h0000};
      CALC_H1_DIFF: raw_diff <= raw - st.raw_prev;
      CALC_H1: h1 <= st.raw_valid ? raw_diff + corr : '0;
      CALC_H2_DIFF: h2_diff <= $signed({h1[31], h1}) - $signed({st.g[31], st.g});
      CALC_H2_SHIFT: h2_step <= 32'(h2_diff >>> setup.h2_shift);
      CALC_H2: if (st.raw_valid) st.g <= st.g + h2_step;

      // PCPC H3 and H4
      CALC_H3_OMEGA: st.omega <= st.omega + term[0][63:32];
      CALC_H4_OMEGA: theta_sum <= st.theta + st.omega;
      CALC_H4_THETA: st.theta <= theta_sum + term[1][63:32];

      CALC_PCPC_CARR: begin
        if (!filter_carr) begin
          st.v  <= {carr_freq, 32'h0};
          st.a  <= '0;
          f_new <= carr_freq;
        end
      end

      CALC_CODE: begin
        if (!filter_code) begin
          st.vc    <= {code_rate, 32'h0};
          st.f_ref <= f_new;
        end
      end

      CALC_AID_DIFF: carr_delta <= f_new - st.f_ref;

      // Rate before the clamp, from the rounded integrator and the aiding
      CALC_RATE_SUM: code_sum <= 34'($signed(rs[63:32])) + $signed(aid_sum[61:28]);

      CALC_RATE_SAT: begin
        if (filter_code) begin
          if (code_sum < 0) begin
            r_new <= '0;
          end else if (code_sum > 34'(rate_limit)) begin
            r_new <= rate_limit;
          end else begin
            r_new <= code_sum[31:0];
          end
        end
      end

      // Residual rate, and the span from the next interval's middle back to the target block
      CALC_RESIDUAL_RATE: begin
        residual_rate <= length_valid ? rate_sum[62:31] : '0;
        residual_span <= $signed(
            {13'h0, length[CSL_LOOP_RECIP_DIVISOR_W-1:1]}
        ) - $signed(
            32'(CSL_LOOP_STEP_SPAN) - {28'h0, boundary[3:0]}
        );
      end

      CALC_RESIDUAL_PHASE: residual_phase <= st.theta - span_sum[31:0];
      CALC_CYCLE_DELTA: cycle_delta <= residual_phase - carry[31:0];

      CALC_FINISH: begin
        st.step        <= f_new - carr_freq;
        st.step_valid  <= post_carr;
        st.bound_prev  <= boundary;
        st.bound_valid <= 1'b1;
        st.pcpc_on     <= pcpc;
        if (pcpc) begin
          st.raw_prev   <= raw;
          st.raw_valid  <= 1'b1;
          st.res_phase  <= residual_phase;
          st.res_rate   <= residual_rate;
          st.res_target <= target;
          st.res_valid  <= 1'b1;
        end
        calc_seq_flags                  <= '0;
        calc_seq_flags[CSL_FLAG_PCPC]   <= pcpc;
        calc_seq_flags[CSL_FLAG_CLOSED] <= setup.carr_en || setup.code_en;
      end

      default: ;
    endcase
  end

  // Highest code rate to post, 6.25% above the last checked one
  assign rate_clamp = 33'(seq_calc_state.r_ref) + 33'(seq_calc_state.r_ref >> 4);

  // Steps of the residual carried to the update
  always_comb begin
    calc_seq_step_valid     = 1'b0;
    calc_seq_cycle_step     = '0;
    calc_seq_phase_step     = '0;
    calc_seq_residual_phase = '0;
    calc_seq_residual_rate  = '0;
    if (pcpc) begin
      calc_seq_cycle_step     = carry_valid ? cycles_sum[47:32] : '0;
      calc_seq_step_valid     = calc_seq_cycle_step != '0;
      calc_seq_residual_phase = residual_phase;
      calc_seq_residual_rate  = residual_rate;
    end else if (pcpc_exit && carry_valid) begin
      calc_seq_step_valid = 1'b1;
      calc_seq_cycle_step = carry[47:32];
      calc_seq_phase_step = carry[31:0];
    end
  end

  // Setup fields, results and bits that these steps do not read
  logic unused_setup;
  assign unused_setup = ^{setup.fll_en, setup.pcpc, length[0], setup.carr_disc, setup.carr_data, setup.fll_data,
                          setup.dll_wide, setup.cn0_log2, setup.pli_shift, setup.lock_thr,
                          setup.jump_thr, setup.cn0_offset, setup.reserved, rate_sum[63],
                          rate_sum[30:0], span_sum[63:32], cycles_sum[63:48], cycles_sum[31:0],
                          carry[63:48]};

  assign calc_seq_state = st;
  assign calc_seq_carr_freq = f_new;
  assign calc_seq_carr_valid = post_carr;
  assign calc_seq_code_rate = r_new;
  assign calc_seq_code_valid = filter_code;

endmodule
