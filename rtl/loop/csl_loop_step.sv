// PCPC terms that need no discriminator output, worked out while it runs.
// From the interval length N it takes the 16-bit reciprocal, the mean extra
// phase of the previous carrier step inside this interval (corr), and the
// previous residual carried on to this dump's target block (x).
module csl_loop_step
  import csl_pkg::*;
  import csl_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     seq_step_start,
    input csl_loop_state_t                          seq_step_state,
    input logic            [CSL_SAMPLE_COUNT_W-1:0] seq_step_boundary,
    input logic            [ CSL_BLOCK_INDEX_W-1:0] seq_step_target,

    output logic                                step_seq_done,
    output logic                                step_seq_length_valid,
    output logic [CSL_LOOP_RECIP_DIVISOR_W-1:0] step_seq_length,
    output logic [        CSL_LOOP_RECIP_W-1:0] step_seq_recip,
    output logic [                        31:0] step_seq_corr,
    output logic                                step_seq_carry_valid,
    output logic [                        63:0] step_seq_carry
);

  localparam int unsigned TERMS = 4;
  localparam int unsigned TAG_W = 2;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_ADD,
    STEP_CHECK,
    STEP_MUL,
    STEP_RECIP,
    STEP_Q_BASE,
    STEP_Q,
    STEP_CORR,
    STEP_DONE
  } step_state_e;

  typedef enum logic [2:0] {
    ADD_LENGTH,
    ADD_TARGET_DIFF,
    ADD_CARRY_1,
    ADD_CARRY_2,
    ADD_SQUARE,
    ADD_CORR_1,
    ADD_CORR_2,
    ADD_CORR_3
  } add_op_e;

  typedef enum logic [1:0] {
    BATCH_CARRY,
    BATCH_SQUARE,
    BATCH_CORR
  } batch_e;

  step_state_e                                    state;
  add_op_e                                        add_op;
  batch_e                                         batch;
  logic            [               TAG_W:0]       mul_issue;
  logic            [               TAG_W:0]       mul_count;
  logic            [               TAG_W:0]       mul_pending;

  csl_loop_state_t                                st;
  logic            [CSL_SAMPLE_COUNT_W-1:0]       boundary;
  logic            [ CSL_BLOCK_INDEX_W-1:0]       target;
  logic            [             TERMS-1:0][63:0] term;
  logic            [                  63:0]       length;
  logic            [                  63:0]       target_diff;
  logic            [                  63:0]       square_recip;
  logic            [                  63:0]       corr_sum;
  logic            [                  11:0]       span;
  logic            [                  31:0]       q_base;
  logic            [                  31:0]       q;
  logic                                           length_valid;
  logic                                           carry_valid;

  // Reciprocal
  logic                                           recip_start;
  logic                                           recip_done;
  logic                                           recip_ready;

  // Multiplier
  logic                                           mul_valid;
  logic signed     [                  16:0]       mul_a;
  logic signed     [                  16:0]       mul_b;
  logic            [                   5:0]       mul_shift;
  logic                                           mul_result_valid;
  logic            [                  63:0]       mul_result;
  logic            [             TAG_W-1:0]       mul_result_tag;

  // Adder
  logic            [                  63:0]       add_a;
  logic            [                  63:0]       add_b;
  logic                                           add_cin;
  logic                                           add_run;
  logic                                           add_done;
  logic            [                  63:0]       add_sum;

  // Products per batch for the residual carry, D^2 and its reciprocal term, and STEP * q
  always_comb begin
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = '0;
    unique case (batch)
      BATCH_CARRY: begin
        unique case (mul_issue[TAG_W-1:0])
          2'd0: begin
            mul_a = $signed(st.res_rate[16:0]);
            mul_b = $signed({1'b0, target_diff[11:0], 4'h0});
          end
          2'd1: begin
            mul_a     = $signed(st.res_rate[16:0]);
            mul_b     = $signed({13'h0, target_diff[15:12]});
            mul_shift = 6'd16;
          end
          default: begin
            mul_a = $signed({5'h0, span});
            mul_b = $signed({5'h0, span});
          end
        endcase
      end
      BATCH_SQUARE: begin
        if (mul_issue[TAG_W-1:0] == 2'd0) begin
          mul_a = $signed({1'b0, term[2][15:0]});
          mul_b = $signed({1'b0, step_seq_recip});
        end else begin
          mul_a     = $signed({10'h0, term[2][22:16]});
          mul_b     = $signed({1'b0, step_seq_recip});
          mul_shift = 6'd16;
        end
      end
      default: begin
        unique case (mul_issue[TAG_W-1:0])
          2'd0: begin
            mul_a = $signed({1'b0, st.step[15:0]});
            mul_b = $signed({1'b0, q[15:0]});
          end
          2'd1: begin
            mul_a     = 17'($signed(st.step[31:16]));
            mul_b     = $signed({1'b0, q[15:0]});
            mul_shift = 6'd16;
          end
          2'd2: begin
            mul_a     = $signed({1'b0, st.step[15:0]});
            mul_b     = $signed({1'b0, q[31:16]});
            mul_shift = 6'd16;
          end
          default: begin
            mul_a     = 17'($signed(st.step[31:16]));
            mul_b     = $signed({1'b0, q[31:16]});
            mul_shift = 6'd32;
          end
        endcase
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
      .seq_mul_tag  (mul_issue[TAG_W-1:0]),
      .mul_seq_valid(mul_result_valid),
      .mul_seq_term (mul_result),
      .mul_seq_tag  (mul_result_tag)
  );

  assign mul_valid = (state == STEP_MUL) && (mul_issue < mul_count);

  csl_loop_recip u_recip (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_recip_start  (recip_start),
      .seq_recip_divisor(length[CSL_LOOP_RECIP_DIVISOR_W-1:0]),
      .recip_seq_done   (recip_done),
      .recip_seq_value  (step_seq_recip)
  );

  // Started with the first product, once the length check is registered
  assign recip_start = (state == STEP_MUL) && (batch == BATCH_CARRY) && (mul_issue == '0) &&
      length_valid;

  // Adder operands
  always_comb begin
    add_a   = '0;
    add_b   = '0;
    add_cin = 1'b0;
    unique case (add_op)
      ADD_LENGTH: begin
        add_a   = boundary;
        add_b   = ~st.bound_prev;
        add_cin = 1'b1;
      end
      ADD_TARGET_DIFF: begin
        add_a   = {4'h0, target};
        add_b   = ~{4'h0, st.res_target};
        add_cin = 1'b1;
      end
      ADD_CARRY_1: begin
        add_a = term[0];
        add_b = term[1];
      end
      ADD_CARRY_2: begin
        add_a = step_seq_carry;
        add_b = {32'h0, st.res_phase};
      end
      ADD_SQUARE: begin
        add_a = term[0];
        add_b = term[1];
      end
      ADD_CORR_1: begin
        add_a = term[0];
        add_b = term[1];
      end
      ADD_CORR_2: begin
        add_a = corr_sum;
        add_b = term[2];
      end
      default: begin
        add_a = corr_sum;
        add_b = term[3];
      end
    endcase
  end

  assign add_run = (state == STEP_ADD);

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
      state         <= STEP_IDLE;
      add_op        <= ADD_LENGTH;
      batch         <= BATCH_CARRY;
      mul_issue     <= '0;
      mul_count     <= '0;
      mul_pending   <= '0;
      recip_ready   <= 1'b0;
      step_seq_done <= 1'b0;
    end else begin
      step_seq_done <= 1'b0;

      if (mul_valid && !mul_result_valid) begin
        mul_pending <= mul_pending + 1'b1;
      end else if (!mul_valid && mul_result_valid) begin
        mul_pending <= mul_pending - 1'b1;
      end
      if (mul_valid) mul_issue <= mul_issue + 1'b1;
      if (recip_start) begin
        recip_ready <= 1'b0;
      end else if (recip_done) begin
        recip_ready <= 1'b1;
      end

      unique case (state)
        STEP_IDLE: begin
          if (seq_step_start) begin
            add_op <= ADD_LENGTH;
            state  <= STEP_ADD;
          end
        end

        STEP_ADD: begin
          if (add_done) begin
            unique case (add_op)
              ADD_LENGTH: add_op <= ADD_TARGET_DIFF;
              ADD_TARGET_DIFF: state <= STEP_CHECK;
              ADD_CARRY_1: add_op <= ADD_CARRY_2;
              ADD_CARRY_2: state <= length_valid ? STEP_RECIP : STEP_DONE;
              ADD_SQUARE: state <= STEP_Q_BASE;
              ADD_CORR_1: add_op <= ADD_CORR_2;
              ADD_CORR_2: add_op <= ADD_CORR_3;
              default: state <= STEP_CORR;
            endcase
          end
        end

        STEP_CHECK: begin
          batch     <= BATCH_CARRY;
          mul_issue <= '0;
          mul_count <= 3'd3;
          state     <= STEP_MUL;
        end

        STEP_MUL: begin
          if (mul_issue == mul_count && mul_pending == '0 && !mul_result_valid) begin
            unique case (batch)
              BATCH_CARRY: add_op <= ADD_CARRY_1;
              BATCH_SQUARE: add_op <= ADD_SQUARE;
              default: add_op <= ADD_CORR_1;
            endcase
            state <= STEP_ADD;
          end
        end

        STEP_RECIP: begin
          if (recip_ready) begin
            batch     <= BATCH_SQUARE;
            mul_issue <= '0;
            mul_count <= 3'd2;
            state     <= STEP_MUL;
          end
        end

        STEP_Q_BASE: state <= STEP_Q;

        STEP_Q: begin
          batch     <= BATCH_CORR;
          mul_issue <= '0;
          mul_count <= 3'd4;
          state     <= STEP_MUL;
        end

        STEP_CORR: state <= STEP_DONE;

        STEP_DONE: begin
          step_seq_done <= 1'b1;
          state         <= STEP_IDLE;
        end

        default: state <= STEP_IDLE;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (mul_result_valid) term[mul_result_tag] <= mul_result;

    unique case (state)
      STEP_IDLE: begin
        if (seq_step_start) begin
          st            <= seq_step_state;
          boundary      <= seq_step_boundary;
          target        <= seq_step_target;
          step_seq_corr <= '0;
        end
      end

      STEP_ADD: begin
        if (add_done) begin
          unique case (add_op)
            ADD_LENGTH: length <= add_sum;
            ADD_TARGET_DIFF: target_diff <= add_sum;
            ADD_CARRY_1, ADD_CARRY_2: step_seq_carry <= add_sum;
            ADD_SQUARE: square_recip <= add_sum;
            default: corr_sum <= add_sum;
          endcase
        end
      end

      // N in range, the residual carry in range, and D
      STEP_CHECK: begin
        length_valid <= st.bound_valid && (length[63:CSL_LOOP_RECIP_DIVISOR_W] == '0) &&
            (length[CSL_LOOP_RECIP_DIVISOR_W-1:0] > CSL_LOOP_RECIP_DIVISOR_W'(1 << 15));
        carry_valid <= st.res_valid && (target_diff[63:16] == '0);
        span <= 12'(CSL_LOOP_STEP_SPAN) - {8'h00, st.bound_prev[3:0]};
      end

      STEP_Q_BASE: q_base <= {length[20:0], 11'h000} - {8'h00, span, 12'h000};
      STEP_Q: q <= q_base + square_recip[51:20];

      STEP_CORR: begin
        if (st.step_valid) step_seq_corr <= corr_sum[43:12];
      end

      default: ;
    endcase
  end

  // Only the step and residual fields of the state are read here
  logic unused_bits;
  assign unused_bits           = ^{st, square_recip[63:52], square_recip[19:0]};

  assign step_seq_length_valid = length_valid;
  assign step_seq_length       = length[CSL_LOOP_RECIP_DIVISOR_W-1:0];
  assign step_seq_carry_valid  = carry_valid;

endmodule
