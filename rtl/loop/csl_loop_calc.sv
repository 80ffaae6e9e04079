// Loop filters and lock detection for one dump at a time.
// A start pulse brings the channel's state, its setup and the discriminator
// outputs; a fixed list of steps then runs the carrier and code filters, the
// aiding, the C/N0 window, the lock indicator and the slip flags, and a done
// pulse returns the new state with the words to post.
module csl_loop_calc
  import csl_pkg::*;
  import csl_loop_pkg::*;
  import csl_loop_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     seq_calc_start,
    input csl_loop_state_t                          seq_calc_state,
    input csl_loop_setup_t                          seq_calc_setup,
    input csl_disc_out_t                            seq_calc_disc,
    input logic            [        CSL_FREQ_W-1:0] seq_calc_carr_freq,
    input logic            [        CSL_RATE_W-1:0] seq_calc_code_rate,
    input logic                                     seq_calc_freq_committed,
    input logic            [CSL_SAMPLE_COUNT_W-1:0] seq_calc_boundary,

    output logic                             calc_seq_done,
    output csl_loop_state_t                  calc_seq_state,
    output logic            [CSL_FREQ_W-1:0] calc_seq_carr_freq,
    output logic                             calc_seq_carr_valid,
    output logic            [CSL_RATE_W-1:0] calc_seq_code_rate,
    output logic                             calc_seq_code_valid,
    output logic            [          15:0] calc_seq_flags
);

  localparam int unsigned TERMS = 7;
  localparam int unsigned TAG_W = 3;
  localparam logic [63:0] ROUND_HALF = 64'h0000_0000_8000_0000;

  typedef enum logic [4:0] {
    CALC_IDLE,
    CALC_MUL_LOOP,
    CALC_CARR,
    CALC_ADD,
    CALC_CODE,
    CALC_AID_DIFF,
    CALC_MUL_AID,
    CALC_RATE_SUM,
    CALC_RATE_SAT,
    CALC_AMPLITUDE,
    CALC_ACCUMULATE,
    CALC_ACCUMULATE_HIGH,
    CALC_MUL_NARROW,
    CALC_LOG,
    CALC_LOG_DIFF,
    CALC_MUL_DB,
    CALC_CN0,
    CALC_PLI,
    CALC_PLI_UPDATE,
    CALC_FLAGS,
    CALC_DONE
  } calc_state_e;

  typedef enum logic [4:0] {
    ADD_A_KA,
    ADD_A_KFA,
    ADD_V_A,
    ADD_V_KF,
    ADD_V_KFF,
    ADD_FS_KP,
    ADD_FS_ROUND,
    ADD_VC_KDI,
    ADD_RS_KDP,
    ADD_RS_ROUND,
    ADD_AID_1,
    ADD_AID_2,
    ADD_AID_3,
    ADD_NB_1,
    ADD_NB_2,
    ADD_NB_3,
    ADD_NB_4,
    ADD_NB_5,
    ADD_X,
    ADD_Y
  } add_op_e;

  typedef enum logic [1:0] {
    BATCH_LOOP,
    BATCH_AID,
    BATCH_NARROW,
    BATCH_DB
  } batch_e;

  calc_state_e                                    state;
  calc_state_e                                    after_mul;
  add_op_e                                        add_op;
  logic                                           add_high;
  logic                                           add_carry;
  logic            [                  31:0]       add_low;
  batch_e                                         batch;
  logic            [             TAG_W-1:0]       mul_issue;
  logic            [             TAG_W-1:0]       mul_count;
  logic            [               TAG_W:0]       mul_pending;

  // Working values
  csl_loop_state_t                                st;
  csl_loop_setup_t                                setup;
  logic signed     [                  15:0]       e_p;
  logic signed     [                  15:0]       e_f;
  logic signed     [                  15:0]       e_c;
  logic signed     [                  31:0]       prompt_i;
  logic signed     [                  31:0]       prompt_q;
  logic            [                  31:0]       prompt_power;
  logic                                           boc_false_lock;
  logic            [        CSL_FREQ_W-1:0]       carr_freq;
  logic            [        CSL_RATE_W-1:0]       code_rate;
  logic            [CSL_SAMPLE_COUNT_W-1:0]       boundary;
  logic                                           filter_carr;
  logic                                           filter_code;
  logic                                           was_locked;
  logic            [                   3:0]       cn0_log2;
  logic            [             TERMS-1:0][63:0] term;
  logic            [                  63:0]       fs;
  logic            [                  63:0]       rs;
  logic            [                  63:0]       aid_sum;
  logic            [                  63:0]       nb_sum;
  logic            [                  63:0]       x;
  logic            [                  63:0]       y;
  logic            [        CSL_FREQ_W-1:0]       f_new;
  logic signed     [                  31:0]       carr_delta;
  logic signed     [                  33:0]       rate_sum;
  logic            [        CSL_RATE_W-1:0]       r_new;
  logic            [                  22:0]       amplitude_i;
  logic signed     [                  23:0]       amplitude_q;
  logic                                           power_carry;
  logic            [                  15:0]       log_x;
  logic            [                  15:0]       log_y;
  logic signed     [                  15:0]       log_diff;
  logic            [                  15:0]       abs_error;
  logic signed     [                  16:0]       pli_diff;
  logic            [                  15:0]       error_delta;
  logic            [                  15:0]       delta_abs;

  // Multiplier
  logic                                           mul_valid;
  logic signed     [                  16:0]       mul_a;
  logic signed     [                  16:0]       mul_b;
  logic            [                   5:0]       mul_shift;
  logic                                           mul_result_valid;
  logic            [                  63:0]       mul_result;
  logic            [             TAG_W-1:0]       mul_result_tag;

  // Adder operands
  logic            [                  63:0]       add_a;
  logic            [                  63:0]       add_b;
  logic                                           add_cin;
  logic            [                  32:0]       add_low_sum;
  logic            [                  31:0]       add_high_sum;
  logic            [                  63:0]       add_sum;

  // Values that the steps below register
  logic signed     [                  32:0]       magnitude_i;
  logic signed     [                  32:0]       wiped_q;
  logic signed     [                  31:0]       cn0_value;
  logic            [                  16:0]       error_magnitude;
  logic            [                  15:0]       error_clamped;
  logic signed     [                  16:0]       pli_step;
  logic                                           locked;
  logic                                           jump;
  logic                                           half;
  logic                                           lock_loss;

  always_comb begin
    magnitude_i = (prompt_i[31] ? -33'(prompt_i) : 33'(prompt_i)) >>> CSL_LOOP_PROMPT_SHIFT;
    wiped_q = (prompt_i[31] ? -33'(prompt_q) : 33'(prompt_q)) >>> CSL_LOOP_PROMPT_SHIFT;
    cn0_value = 32'($signed(term[0]) >>> CSL_LOOP_DB_SHIFT) + 32'($signed(setup.cn0_offset));
    error_magnitude = e_p[15] ? -17'(e_p) : 17'(e_p);
    error_clamped = (error_magnitude > 17'h7FFF) ? 16'h7FFF : error_magnitude[15:0];
    pli_step = pli_diff >>> setup.pli_shift;
    locked = st.pli < {3'b000, setup.lock_thr, 7'h00};
    jump = was_locked && (setup.jump_thr != '0) && (delta_abs > {1'b0, setup.jump_thr, 9'h000});
    half = was_locked && (setup.carr_disc == 2'(CSL_DISC_ATAN2)) && (abs_error >= 16'h4000);
    lock_loss = was_locked && !locked;
  end

  function automatic logic signed [16:0] gain_operand(input logic [9:0] mantissa);
    return $signed({7'b0, mantissa});
  endfunction

  function automatic logic signed [16:0] error_operand(input logic signed [15:0] error);
    return 17'(error);
  endfunction

  // Multiply operands per batch
  always_comb begin
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = '0;
    unique case (batch)
      BATCH_LOOP: begin
        unique case (mul_issue)
          3'd0: begin
            mul_a     = setup.third ? error_operand(e_p) : '0;
            mul_b     = gain_operand(setup.ka.mantissa);
            mul_shift = setup.ka.shift;
          end
          3'd1: begin
            mul_a     = setup.third ? error_operand(e_f) : '0;
            mul_b     = gain_operand(setup.kfa.mantissa);
            mul_shift = setup.kfa.shift;
          end
          3'd2: begin
            mul_a     = error_operand(e_p);
            mul_b     = gain_operand(setup.kf.mantissa);
            mul_shift = setup.kf.shift;
          end
          3'd3: begin
            mul_a     = error_operand(e_f);
            mul_b     = gain_operand(setup.kff.mantissa);
            mul_shift = setup.kff.shift;
          end
          3'd4: begin
            mul_a     = error_operand(e_p);
            mul_b     = gain_operand(setup.kp.mantissa);
            mul_shift = setup.kp.shift;
          end
          3'd5: begin
            mul_a     = error_operand(e_c);
            mul_b     = gain_operand(setup.kdi.mantissa);
            mul_shift = setup.kdi.shift;
          end
          default: begin
            mul_a     = error_operand(e_c);
            mul_b     = gain_operand(setup.kdp.mantissa);
            mul_shift = setup.kdp.shift;
          end
        endcase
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
      BATCH_NARROW: begin
        // Squares of SUM_I and |SUM_Q| from their 16-bit halves
        unique case (mul_issue)
          3'd0: begin
            mul_a = $signed({1'b0, st.sum_i[15:0]});
            mul_b = $signed({1'b0, st.sum_i[15:0]});
          end
          3'd1: begin
            mul_a     = $signed({1'b0, st.sum_i[31:16]});
            mul_b     = $signed({1'b0, st.sum_i[15:0]});
            mul_shift = 6'd17;
          end
          3'd2: begin
            mul_a     = $signed({1'b0, st.sum_i[31:16]});
            mul_b     = $signed({1'b0, st.sum_i[31:16]});
            mul_shift = 6'd32;
          end
          3'd3: begin
            mul_a = $signed({1'b0, x[15:0]});
            mul_b = $signed({1'b0, x[15:0]});
          end
          3'd4: begin
            mul_a     = $signed({1'b0, x[31:16]});
            mul_b     = $signed({1'b0, x[15:0]});
            mul_shift = 6'd17;
          end
          default: begin
            mul_a     = $signed({1'b0, x[31:16]});
            mul_b     = $signed({1'b0, x[31:16]});
            mul_shift = 6'd32;
          end
        endcase
      end
      default: begin
        mul_a = 17'(log_diff);
        mul_b = $signed({1'b0, CSL_LOOP_DB_PER_LOG2});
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

  assign mul_valid = (state == CALC_MUL_LOOP || state == CALC_MUL_AID ||
                      state == CALC_MUL_NARROW || state == CALC_MUL_DB) && (mul_issue < mul_count);

  // Adder operands, one 64-bit sum in two 32-bit halves
  always_comb begin
    add_a   = '0;
    add_b   = '0;
    add_cin = 1'b0;
    unique case (add_op)
      ADD_A_KA: begin
        add_a = setup.third ? st.a : '0;
        add_b = term[0];
      end
      ADD_A_KFA: begin
        add_a = st.a;
        add_b = term[1];
      end
      ADD_V_A: begin
        add_a = st.v;
        add_b = st.a;
      end
      ADD_V_KF: begin
        add_a = st.v;
        add_b = term[2];
      end
      ADD_V_KFF: begin
        add_a = st.v;
        add_b = term[3];
      end
      ADD_FS_KP: begin
        add_a = st.v;
        add_b = term[4];
      end
      ADD_FS_ROUND: begin
        add_a = fs;
        add_b = ROUND_HALF;
      end
      ADD_VC_KDI: begin
        add_a = st.vc;
        add_b = term[5];
      end
      ADD_RS_KDP: begin
        add_a = st.vc;
        add_b = term[6];
      end
      ADD_RS_ROUND: begin
        add_a = rs;
        add_b = ROUND_HALF;
      end
      ADD_AID_1: begin
        add_a = term[0];
        add_b = term[1];
      end
      ADD_AID_2: begin
        add_a = aid_sum;
        add_b = term[2];
      end
      ADD_AID_3: begin
        add_a = aid_sum;
        add_b = term[3];
      end
      ADD_NB_1: begin
        add_a = term[0];
        add_b = term[1];
      end
      ADD_NB_2: begin
        add_a = nb_sum;
        add_b = term[2];
      end
      ADD_NB_3: begin
        add_a = nb_sum;
        add_b = term[3];
      end
      ADD_NB_4: begin
        add_a = nb_sum;
        add_b = term[4];
      end
      ADD_NB_5: begin
        add_a = nb_sum;
        add_b = term[5];
      end
      ADD_X: begin
        add_a   = {16'h0000, nb_sum[63:16]};
        add_b   = ~{24'h0, st.sum_p};
        add_cin = 1'b1;
      end
      default: begin
        add_a   = {24'h0, st.sum_p} << cn0_log2;
        add_b   = ~{16'h0000, nb_sum[63:16]};
        add_cin = 1'b1;
      end
    endcase
  end

  assign add_low_sum  = {1'b0, add_a[31:0]} + {1'b0, add_b[31:0]} + 33'(add_cin);
  assign add_high_sum = add_a[63:32] + add_b[63:32] + 32'(add_carry);
  assign add_sum      = {add_high_sum, add_low};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= CALC_IDLE;
      after_mul     <= CALC_IDLE;
      add_op        <= ADD_A_KA;
      add_high      <= 1'b0;
      batch         <= BATCH_LOOP;
      mul_issue     <= '0;
      mul_count     <= '0;
      mul_pending   <= '0;
      calc_seq_done <= 1'b0;
    end else begin
      calc_seq_done <= 1'b0;

      // Multiplies in flight
      if (mul_valid && !mul_result_valid) begin
        mul_pending <= mul_pending + 1'b1;
      end else if (!mul_valid && mul_result_valid) begin
        mul_pending <= mul_pending - 1'b1;
      end
      if (mul_valid) mul_issue <= mul_issue + 1'b1;

      unique case (state)
        CALC_IDLE: begin
          if (seq_calc_start) begin
            batch     <= BATCH_LOOP;
            mul_issue <= '0;
            mul_count <= 3'd7;
            after_mul <= CALC_CARR;
            state     <= CALC_MUL_LOOP;
          end
        end

        CALC_MUL_LOOP, CALC_MUL_AID, CALC_MUL_NARROW, CALC_MUL_DB: begin
          if (mul_issue == mul_count && mul_pending == '0 && !mul_result_valid) begin
            state <= after_mul;
          end
        end

        CALC_CARR: begin
          if (filter_carr) begin
            add_op   <= ADD_A_KA;
            add_high <= 1'b0;
            state    <= CALC_ADD;
          end else begin
            state <= CALC_CODE;
          end
        end

        CALC_ADD: begin
          add_high <= !add_high;
          if (add_high) begin
            unique case (add_op)
              ADD_A_KA: add_op <= ADD_A_KFA;
              ADD_A_KFA: add_op <= ADD_V_A;
              ADD_V_A: add_op <= ADD_V_KF;
              ADD_V_KF: add_op <= ADD_V_KFF;
              ADD_V_KFF: add_op <= ADD_FS_KP;
              ADD_FS_KP: add_op <= ADD_FS_ROUND;
              ADD_FS_ROUND: state <= CALC_CODE;
              ADD_VC_KDI: add_op <= ADD_RS_KDP;
              ADD_RS_KDP: add_op <= ADD_RS_ROUND;
              ADD_RS_ROUND: state <= CALC_AID_DIFF;
              ADD_AID_1: add_op <= ADD_AID_2;
              ADD_AID_2: add_op <= ADD_AID_3;
              ADD_AID_3: state <= CALC_RATE_SUM;
              ADD_NB_1: add_op <= ADD_NB_2;
              ADD_NB_2: add_op <= ADD_NB_3;
              ADD_NB_3: add_op <= ADD_NB_4;
              ADD_NB_4: add_op <= ADD_NB_5;
              ADD_NB_5: add_op <= ADD_X;
              ADD_X: add_op <= ADD_Y;
              default: state <= CALC_LOG;
            endcase
          end
        end

        CALC_CODE: begin
          if (filter_code) begin
            add_op   <= ADD_VC_KDI;
            add_high <= 1'b0;
            state    <= CALC_ADD;
          end else begin
            state <= CALC_AMPLITUDE;
          end
        end

        CALC_AID_DIFF: begin
          if (setup.aid_en) begin
            batch     <= BATCH_AID;
            mul_issue <= '0;
            mul_count <= 3'd4;
            after_mul <= CALC_ADD;
            add_op    <= ADD_AID_1;
            add_high  <= 1'b0;
            state     <= CALC_MUL_AID;
          end else begin
            state <= CALC_RATE_SUM;
          end
        end

        CALC_RATE_SUM:   state <= CALC_RATE_SAT;
        CALC_RATE_SAT:   state <= CALC_AMPLITUDE;
        CALC_AMPLITUDE:  state <= CALC_ACCUMULATE;
        CALC_ACCUMULATE: state <= CALC_ACCUMULATE_HIGH;

        CALC_ACCUMULATE_HIGH: begin
          if (st.win_count == CSL_LOOP_WIN_W'(1 << cn0_log2)) begin
            batch     <= BATCH_NARROW;
            mul_issue <= '0;
            mul_count <= 3'd6;
            after_mul <= CALC_ADD;
            add_op    <= ADD_NB_1;
            add_high  <= 1'b0;
            state     <= CALC_MUL_NARROW;
          end else begin
            state <= CALC_PLI;
          end
        end

        CALC_LOG: state <= CALC_LOG_DIFF;

        CALC_LOG_DIFF: begin
          batch     <= BATCH_DB;
          mul_issue <= '0;
          mul_count <= 3'd1;
          after_mul <= CALC_CN0;
          state     <= CALC_MUL_DB;
        end

        CALC_CN0: state <= CALC_PLI;
        CALC_PLI: state <= CALC_PLI_UPDATE;
        CALC_PLI_UPDATE: state <= CALC_FLAGS;

        CALC_FLAGS: begin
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
          st             <= seq_calc_state;
          setup          <= seq_calc_setup;
          e_p            <= seq_calc_disc.phase_err;
          e_f            <= seq_calc_setup.fll_en ? seq_calc_disc.freq_err : '0;
          e_c            <= seq_calc_disc.code_err;
          prompt_i       <= seq_calc_disc.prompt_i;
          prompt_q       <= seq_calc_disc.prompt_q;
          prompt_power   <= seq_calc_disc.prompt_power;
          boc_false_lock <= seq_calc_disc.boc_false_lock;
          carr_freq      <= seq_calc_carr_freq;
          code_rate      <= seq_calc_code_rate;
          boundary       <= seq_calc_boundary;
          filter_carr    <= seq_calc_setup.carr_en && !seq_calc_freq_committed;
          filter_code    <= seq_calc_setup.code_en && !seq_calc_freq_committed;
          was_locked     <= seq_calc_state.locked;
          cn0_log2       <= csl_loop_cn0_log2(seq_calc_setup.cn0_log2);
          rate_sum       <= '0;
          aid_sum        <= '0;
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
        if (!add_high) begin
          {add_carry, add_low} <= add_low_sum;
        end else begin
          unique case (add_op)
            ADD_A_KA, ADD_A_KFA: st.a <= add_sum;
            ADD_V_A, ADD_V_KF, ADD_V_KFF: st.v <= add_sum;
            ADD_FS_KP: fs <= add_sum;
            ADD_FS_ROUND: f_new <= add_sum[63:32];
            ADD_VC_KDI: st.vc <= add_sum;
            ADD_RS_KDP: rs <= add_sum;
            ADD_RS_ROUND: rs <= add_sum;
            ADD_AID_1, ADD_AID_2, ADD_AID_3: aid_sum <= add_sum;
            ADD_NB_1, ADD_NB_2, ADD_NB_3, ADD_NB_4, ADD_NB_5: nb_sum <= add_sum;
            ADD_X: x <= add_sum;
            default: y <= add_sum;
          endcase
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
      CALC_RATE_SUM: begin
        rate_sum <= 34'($signed(rs[63:32])) + $signed(aid_sum[61:28]);
      end

      CALC_RATE_SAT: begin
        if (rate_sum < 0) begin
          r_new <= '0;
        end else if (rate_sum > 34'(CSL_RATE_MAX)) begin
          r_new <= CSL_RATE_MAX;
        end else begin
          r_new <= rate_sum[31:0];
        end
      end

      // Prompt wiped by the sign of its own I, clamped to 23 bits
      CALC_AMPLITUDE: begin
        amplitude_i <= (magnitude_i > 33'(CSL_LOOP_AMPLITUDE_MAX)) ? 23'h7F_FFFF : magnitude_i[22:0];
        if (wiped_q > 33'(CSL_LOOP_AMPLITUDE_MAX)) begin
          amplitude_q <= 24'sh7F_FFFF;
        end else if (wiped_q < -33'(CSL_LOOP_AMPLITUDE_MAX)) begin
          amplitude_q <= -24'sh7F_FFFF;
        end else begin
          amplitude_q <= wiped_q[23:0];
        end
      end

      CALC_ACCUMULATE: begin
        st.sum_i                      <= st.sum_i + 32'(amplitude_i);
        st.sum_q                      <= st.sum_q + 32'(amplitude_q);
        {power_carry, st.sum_p[31:0]} <= {1'b0, st.sum_p[31:0]} + {1'b0, prompt_power};
        st.win_count                  <= st.win_count + 1'b1;
      end

      CALC_ACCUMULATE_HIGH: begin
        st.sum_p[CSL_LOOP_POWER_SUM_W-1:32] <= st.sum_p[CSL_LOOP_POWER_SUM_W-1:32] +
            (CSL_LOOP_POWER_SUM_W - 32)'(power_carry);
        // |SUM_Q| for its square, kept in x until the sums need it
        x <= {32'h0, st.sum_q[31] ? -st.sum_q : st.sum_q};
      end

      CALC_LOG: begin
        log_x <= csl_loop_log2(x);
        log_y <= csl_loop_log2(y);
      end

      CALC_LOG_DIFF: log_diff <= $signed(log_x) - $signed(log_y);

      CALC_CN0: begin
        if ($signed(x) <= 0) begin
          st.cn0 <= '0;
        end else if ($signed(y) <= 0) begin
          st.cn0 <= 16'hFFFF;
        end else if (cn0_value < 0) begin
          st.cn0 <= '0;
        end else if (cn0_value > 32'sh0000_FFFF) begin
          st.cn0 <= 16'hFFFF;
        end else begin
          st.cn0 <= cn0_value[15:0];
        end
        st.cn0_valid <= 1'b1;
        st.win_count <= '0;
        st.sum_i     <= '0;
        st.sum_q     <= '0;
        st.sum_p     <= '0;
      end

      CALC_PLI: begin
        abs_error   <= error_magnitude[15:0];
        pli_diff    <= $signed({1'b0, error_clamped}) - $signed({1'b0, st.pli});
        error_delta <= e_p - st.e_prev;
      end

      CALC_PLI_UPDATE: begin
        st.pli    <= 16'($signed({1'b0, st.pli}) + pli_step);
        delta_abs <= error_delta[15] ? -error_delta : error_delta;
      end

      CALC_FLAGS: begin
        st.locked                               <= locked;
        st.slips                                <= st.slips + 4'(jump || half);
        st.prev_i                               <= prompt_i;
        st.prev_q                               <= prompt_q;
        st.prev_valid                           <= 1'b1;
        st.e_prev                               <= e_p;
        st.bound_prev                           <= boundary;
        st.bound_valid                          <= 1'b1;
        st.pcpc_on                              <= setup.pcpc;
        st.step                                 <= f_new - carr_freq;
        st.step_valid                           <= filter_carr;
        calc_seq_flags                          <= '0;
        calc_seq_flags[CSL_FLAG_LOCK]           <= locked;
        calc_seq_flags[CSL_FLAG_CN0_VALID]      <= st.cn0_valid;
        calc_seq_flags[CSL_FLAG_LOCK_LOSS]      <= lock_loss;
        calc_seq_flags[CSL_FLAG_PHASE_JUMP]     <= jump;
        calc_seq_flags[CSL_FLAG_HALF_CYCLE]     <= half;
        calc_seq_flags[CSL_FLAG_BOC_FALSE_LOCK] <= boc_false_lock;
        calc_seq_flags[CSL_FLAG_CLOSED]         <= setup.carr_en || setup.code_en;
        calc_seq_flags[CSL_FLAG_SLIPS+:4]       <= st.slips + 4'(jump || half);
      end

      default: ;
    endcase
  end

  // PCPC and the discriminator modes are not used by the filter steps
  logic unused_setup;
  assign unused_setup = ^{setup.code_en, setup.fll_en, setup.carr_data, setup.fll_data, setup.dll_wide,
                          setup.cn0_log2, setup.h2_shift, setup.k1, setup.k2, setup.reserved};

  assign calc_seq_state = st;
  assign calc_seq_carr_freq = f_new;
  assign calc_seq_carr_valid = filter_carr;
  assign calc_seq_code_rate = r_new;
  assign calc_seq_code_valid = filter_code;

endmodule
