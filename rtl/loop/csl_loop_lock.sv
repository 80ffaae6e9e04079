// Lock detection for one dump at a time.
// A start pulse brings the channel's lock state and the discriminator outputs.
// The steps add the data-wiped prompt to the C/N0 window, turn a full window
// into C/N0 through a log table, filter the phase lock indicator and raise the
// slip flags. It has its own multiplier so it runs beside the loop filters.
module csl_loop_lock
  import csl_pkg::*;
  import csl_loop_pkg::*;
  import csl_loop_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            seq_lock_start,
    input csl_loop_state_t seq_lock_state,
    input csl_loop_setup_t seq_lock_setup,
    input csl_disc_out_t   seq_lock_disc,

    output logic                   lock_seq_done,
    output csl_loop_state_t        lock_seq_state,
    output logic            [15:0] lock_seq_flags
);

  localparam int unsigned TERMS = 6;
  localparam int unsigned TAG_W = 3;

  typedef enum logic [3:0] {
    LOCK_IDLE,
    LOCK_AMPLITUDE,
    LOCK_ACCUMULATE,
    LOCK_ACCUMULATE_HIGH,
    LOCK_MUL_NARROW,
    LOCK_ADD,
    LOCK_LOG,
    LOCK_LOG_DIFF,
    LOCK_MUL_DB,
    LOCK_CN0,
    LOCK_PLI,
    LOCK_PLI_UPDATE,
    LOCK_FLAGS,
    LOCK_DONE
  } lock_state_e;

  typedef enum logic [2:0] {
    ADD_NB_1,
    ADD_NB_2,
    ADD_NB_3,
    ADD_NB_4,
    ADD_NB_5,
    ADD_X,
    ADD_Y
  } add_op_e;

  lock_state_e                       state;
  lock_state_e                       after_mul;
  add_op_e                           add_op;
  logic                              narrow;
  logic            [TAG_W-1:0]       mul_issue;
  logic            [TAG_W-1:0]       mul_count;
  logic            [  TAG_W:0]       mul_pending;

  // Working values
  csl_loop_state_t                   st;
  csl_loop_setup_t                   setup;
  logic signed     [     15:0]       e_p;
  logic signed     [     31:0]       prompt_i;
  logic signed     [     31:0]       prompt_q;
  logic            [     31:0]       prompt_power;
  logic                              boc_false_lock;
  logic                              was_locked;
  logic            [      3:0]       cn0_log2;
  logic            [TERMS-1:0][63:0] term;
  logic            [     63:0]       nb_sum;
  logic            [     63:0]       wide_power;
  logic            [     63:0]       x;
  logic            [     63:0]       y;
  logic            [     22:0]       amplitude_i;
  logic signed     [     23:0]       amplitude_q;
  logic                              power_carry;
  logic            [     15:0]       log_x;
  logic            [     15:0]       log_y;
  logic signed     [     15:0]       log_diff;
  logic            [     15:0]       abs_error;
  logic signed     [     16:0]       pli_diff;
  logic            [     15:0]       error_delta;
  logic            [     15:0]       delta_abs;
  logic signed     [     31:0]       cn0_value;

  // Multiplier
  logic                              mul_valid;
  logic signed     [     16:0]       mul_a;
  logic signed     [     16:0]       mul_b;
  logic            [      5:0]       mul_shift;
  logic                              mul_result_valid;
  logic            [     63:0]       mul_result;
  logic            [TAG_W-1:0]       mul_result_tag;

  // Adder
  logic            [     63:0]       add_a;
  logic            [     63:0]       add_b;
  logic                              add_cin;
  logic                              add_run;
  logic                              add_done;
  logic            [     63:0]       add_sum;

  // Values that the steps below register
  logic signed     [     32:0]       magnitude_i;
  logic signed     [     32:0]       wiped_q;
  logic            [     16:0]       error_magnitude;
  logic            [     15:0]       error_clamped;
  logic signed     [     16:0]       pli_step;
  logic                              window_full;
  logic                              window_over;
  logic                              locked;
  logic                              jump;
  logic                              half;
  logic                              lock_loss;

  always_comb begin
    magnitude_i = (prompt_i[31] ? -33'(prompt_i) : 33'(prompt_i)) >>> CSL_LOOP_PROMPT_SHIFT;
    wiped_q = (prompt_i[31] ? -33'(prompt_q) : 33'(prompt_q)) >>> CSL_LOOP_PROMPT_SHIFT;
    error_magnitude = e_p[15] ? -17'(e_p) : 17'(e_p);
    error_clamped = (error_magnitude > 17'h7FFF) ? 16'h7FFF : error_magnitude[15:0];
    window_full = st.win_count == CSL_LOOP_WIN_W'(1 << cn0_log2);
    window_over = st.win_count > CSL_LOOP_WIN_W'(1 << cn0_log2);
    pli_step = pli_diff >>> setup.pli_shift;
    locked = st.pli < {3'b000, setup.lock_thr, 7'h00};
    jump = was_locked && st.prev_valid && (setup.jump_thr != '0) && (delta_abs > {1'b0, setup.jump_thr, 9'h000});
    half = was_locked && (setup.carr_disc == 2'(CSL_DISC_ATAN2)) && (abs_error >= 16'h4000);
    lock_loss = was_locked && !locked;
  end

  // Squares of SUM_I and |SUM_Q| from their 16-bit halves, then the dB scale
  always_comb begin
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = '0;
    if (!narrow) begin
      mul_a = 17'(log_diff);
      mul_b = $signed({1'b0, CSL_LOOP_DB_PER_LOG2});
    end else begin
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

  assign mul_valid = (state == LOCK_MUL_NARROW || state == LOCK_MUL_DB) && (mul_issue < mul_count);

  // Operands of the 64-bit sum
  always_comb begin
    add_a   = nb_sum;
    add_b   = '0;
    add_cin = 1'b0;
    unique case (add_op)
      ADD_NB_1: begin
        add_a = term[0];
        add_b = term[1];
      end
      ADD_NB_2: add_b = term[2];
      ADD_NB_3: add_b = term[3];
      ADD_NB_4: add_b = term[4];
      ADD_NB_5: add_b = term[5];
      ADD_X: begin
        add_a   = {16'h0000, nb_sum[63:16]};
        add_b   = ~{24'h0, st.sum_p};
        add_cin = 1'b1;
      end
      default: begin
        add_a   = wide_power;
        add_b   = ~{16'h0000, nb_sum[63:16]};
        add_cin = 1'b1;
      end
    endcase
  end

  assign add_run = (state == LOCK_ADD);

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
      state         <= LOCK_IDLE;
      after_mul     <= LOCK_IDLE;
      add_op        <= ADD_NB_1;
      narrow        <= 1'b0;
      mul_issue     <= '0;
      mul_count     <= '0;
      mul_pending   <= '0;
      lock_seq_done <= 1'b0;
    end else begin
      lock_seq_done <= 1'b0;

      if (mul_valid && !mul_result_valid) begin
        mul_pending <= mul_pending + 1'b1;
      end else if (!mul_valid && mul_result_valid) begin
        mul_pending <= mul_pending - 1'b1;
      end
      if (mul_valid) mul_issue <= mul_issue + 1'b1;

      unique case (state)
        LOCK_IDLE: if (seq_lock_start) state <= LOCK_AMPLITUDE;
        LOCK_AMPLITUDE: state <= LOCK_ACCUMULATE;
        LOCK_ACCUMULATE: state <= LOCK_ACCUMULATE_HIGH;

        LOCK_ACCUMULATE_HIGH: begin
          if (window_full) begin
            narrow    <= 1'b1;
            mul_issue <= '0;
            mul_count <= 3'd6;
            after_mul <= LOCK_ADD;
            add_op    <= ADD_NB_1;
            state     <= LOCK_MUL_NARROW;
          end else begin
            state <= LOCK_PLI;
          end
        end

        LOCK_MUL_NARROW, LOCK_MUL_DB: begin
          if (mul_issue == mul_count && mul_pending == '0 && !mul_result_valid) begin
            state <= after_mul;
          end
        end

        LOCK_ADD: begin
          if (add_done) begin
            unique case (add_op)
              ADD_NB_1: add_op <= ADD_NB_2;
              ADD_NB_2: add_op <= ADD_NB_3;
              ADD_NB_3: add_op <= ADD_NB_4;
              ADD_NB_4: add_op <= ADD_NB_5;
              ADD_NB_5: add_op <= ADD_X;
              ADD_X: add_op <= ADD_Y;
              default: state <= LOCK_LOG;
            endcase
          end
        end

        LOCK_LOG: state <= LOCK_LOG_DIFF;

        LOCK_LOG_DIFF: begin
          narrow    <= 1'b0;
          mul_issue <= '0;
          mul_count <= 3'd1;
          after_mul <= LOCK_CN0;
          state     <= LOCK_MUL_DB;
        end

        LOCK_CN0: state <= LOCK_PLI;
        LOCK_PLI: state <= LOCK_PLI_UPDATE;
        LOCK_PLI_UPDATE: state <= LOCK_FLAGS;

        LOCK_FLAGS: begin
          lock_seq_done <= 1'b1;
          state         <= LOCK_DONE;
        end

        default: state <= LOCK_IDLE;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (mul_result_valid) term[mul_result_tag] <= mul_result;

    unique case (state)
      LOCK_IDLE: begin
        if (seq_lock_start) begin
          st             <= seq_lock_state;
          setup          <= seq_lock_setup;
          e_p            <= seq_lock_disc.phase_err;
          prompt_i       <= seq_lock_disc.prompt_i;
          prompt_q       <= seq_lock_disc.prompt_q;
          prompt_power   <= seq_lock_disc.prompt_power;
          boc_false_lock <= seq_lock_disc.boc_false_lock;
          was_locked     <= seq_lock_state.locked;
          cn0_log2       <= csl_loop_cn0_log2(seq_lock_setup.cn0_log2);
        end
      end

      // Prompt wiped by the sign of its own I, clamped to 23 bits
      LOCK_AMPLITUDE: begin
        amplitude_i <= (magnitude_i > 33'(CSL_LOOP_AMPLITUDE_MAX)) ? 23'h7F_FFFF : magnitude_i[22:0];
        if (wiped_q > 33'(CSL_LOOP_AMPLITUDE_MAX)) begin
          amplitude_q <= 24'sh7F_FFFF;
        end else if (wiped_q < -33'(CSL_LOOP_AMPLITUDE_MAX)) begin
          amplitude_q <= -24'sh7F_FFFF;
        end else begin
          amplitude_q <= wiped_q[23:0];
        end
      end

      LOCK_ACCUMULATE: begin
        st.sum_i <= st.sum_i + 32'(amplitude_i);
        st.sum_q <= st.sum_q + 32'(amplitude_q);
        {power_carry, st.sum_p[31:0]} <= {1'b0, st.sum_p[31:0]} + {1'b0, prompt_power};
        st.win_count <= st.win_count + 1'b1;
      end

      LOCK_ACCUMULATE_HIGH: begin
        // Drop a window that a lowered CN0_LOG2 has left past K, because its
        // sums cover more than K dumps and would read as C/N0 0xFFFF
        if (window_over) begin
          st.win_count <= '0;
          st.sum_i     <= '0;
          st.sum_q     <= '0;
          st.sum_p     <= '0;
        end else begin
          st.sum_p[CSL_LOOP_POWER_SUM_W-1:32] <= st.sum_p[CSL_LOOP_POWER_SUM_W-1:32] +
              (CSL_LOOP_POWER_SUM_W - 32)'(power_carry);
        end
        // |SUM_Q| for its square, kept in x until the sums need it
        x <= {32'h0, st.sum_q[31] ? -st.sum_q : st.sum_q};
      end

      LOCK_ADD: begin
        if (add_done) begin
          unique case (add_op)
            ADD_X:   x <= add_sum;
            ADD_Y:   y <= add_sum;
            default: nb_sum <= add_sum;
          endcase
        end
      end

      // K times the wideband power, registered ahead of its sum
      LOCK_MUL_NARROW: wide_power <= {24'h0, st.sum_p} << cn0_log2;

      LOCK_LOG: begin
        log_x <= csl_loop_log2(x);
        log_y <= csl_loop_log2(y);
      end

      LOCK_LOG_DIFF: log_diff <= $signed(log_x) - $signed(log_y);

      // C/N0 before saturation, summed a state ahead of it. The dB product
      // lands in term[0] at least one cycle before this state is left, so the
      // last value taken here is the final one.
      LOCK_MUL_DB: begin
        cn0_value <= 32'($signed(term[0]) >>> CSL_LOOP_DB_SHIFT) + 32'($signed(setup.cn0_offset));
      end

      LOCK_CN0: begin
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

      LOCK_PLI: begin
        abs_error   <= error_magnitude[15:0];
        pli_diff    <= $signed({1'b0, error_clamped}) - $signed({1'b0, st.pli});
        error_delta <= e_p - st.e_prev;
      end

      LOCK_PLI_UPDATE: begin
        st.pli    <= 16'($signed({1'b0, st.pli}) + pli_step);
        delta_abs <= error_delta[15] ? -error_delta : error_delta;
      end

      LOCK_FLAGS: begin
        st.locked                               <= locked;
        st.slips                                <= st.slips + 4'(jump || half);
        st.e_prev                               <= e_p;
        st.prev_i                               <= prompt_i;
        st.prev_q                               <= prompt_q;
        st.prev_valid                           <= 1'b1;
        lock_seq_flags                          <= '0;
        lock_seq_flags[CSL_FLAG_LOCK]           <= locked;
        lock_seq_flags[CSL_FLAG_CN0_VALID]      <= st.cn0_valid;
        lock_seq_flags[CSL_FLAG_LOCK_LOSS]      <= lock_loss;
        lock_seq_flags[CSL_FLAG_PHASE_JUMP]     <= jump;
        lock_seq_flags[CSL_FLAG_HALF_CYCLE]     <= half;
        lock_seq_flags[CSL_FLAG_BOC_FALSE_LOCK] <= boc_false_lock;
        lock_seq_flags[CSL_FLAG_SLIPS+:4]       <= st.slips + 4'(jump || half);
      end

      default: ;
    endcase
  end

  // Gains, modes and errors that only the loop filters read
  logic unused_setup;
  assign unused_setup = ^{seq_lock_disc.freq_err, seq_lock_disc.code_err, setup.carr_en, setup.code_en, setup.third, setup.fll_en, setup.carr_data,
                          setup.fll_data, setup.dll_wide, setup.pcpc, setup.aid_en, setup.cn0_log2,
                          setup.kp, setup.kf, setup.ka, setup.kff, setup.kfa, setup.kdp, setup.kdi,
                          setup.aid_ratio, setup.h2_shift, setup.k1, setup.k2, setup.reserved};

  assign lock_seq_state = st;

endmodule
