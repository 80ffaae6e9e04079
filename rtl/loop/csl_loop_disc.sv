// Discriminator datapath of the loop unit. A request is held for 32 cycles
// while a fixed step list issues its three CORDIC and six power operations
// into the shared pipelines, and the rotated prompt and the DLL powers then
// take one divider slot each. Every result lands in a hold register within a
// window shorter than 32 cycles before the output pulse, so a new request can
// start while the previous one is still in flight.
module csl_loop_disc
  import csl_pkg::*;
  import csl_loop_disc_pkg::*;
#(
    parameter int unsigned TAG_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      core_disc_valid,
    output logic                      disc_core_ready,
    input  csl_disc_in_t              core_disc_in,
    input  logic          [TAG_W-1:0] core_disc_tag,
    output logic                      disc_core_valid,
    output csl_disc_out_t             disc_core_out,
    output logic          [TAG_W-1:0] disc_core_tag
);

  // Schedule
  localparam int unsigned ISSUE_STEPS = 32;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned CORDIC_LATENCY = 24;
  localparam int unsigned NB_PREP_LATENCY = 3;
  localparam int unsigned POWER_LATENCY = 5;
  localparam int unsigned DLL_PREP_LATENCY = 4;
  localparam int unsigned STEP_ROT = 0;
  localparam int unsigned STEP_VEC_CUR = 1;
  localparam int unsigned STEP_VEC_PREV = 2;
  localparam int unsigned STEP_DLL_LATE =
      STEP_ROT + CORDIC_LATENCY + NB_PREP_LATENCY + 1 - POWER_LATENCY - DLL_PREP_LATENCY;
  localparam int unsigned STEP_DLL_EARLY = STEP_DLL_LATE - 1;
  localparam int unsigned STEP_SELECT = STEP_DLL_LATE + 1;
  localparam int unsigned STEP_VERY_EARLY = STEP_DLL_LATE + 2;
  localparam int unsigned STEP_PROMPT = STEP_DLL_LATE + 3;
  localparam int unsigned STEP_VERY_LATE = STEP_DLL_LATE + 4;

  // Operation tags
  localparam logic [1:0] OP_ROT = 2'd0;
  localparam logic [1:0] OP_VEC_CUR = 2'd1;
  localparam logic [1:0] OP_VEC_PREV = 2'd2;
  localparam logic [2:0] POWER_EARLY = 3'd0;
  localparam logic [2:0] POWER_LATE = 3'd1;
  localparam logic [2:0] POWER_SELECT = 3'd2;
  localparam logic [2:0] POWER_VERY_EARLY = 3'd3;
  localparam logic [2:0] POWER_PROMPT = 3'd4;
  localparam logic [2:0] POWER_VERY_LATE = 3'd5;

  localparam int unsigned POWER_W = 48;
  localparam int unsigned DLL_W = 23;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    csl_carr_disc_e   carr_disc;
    logic             fll_data;
    logic             prev_valid;
  } pending_t;

  typedef struct packed {
    csl_sum_t [CSL_CORRELATORS-1:0] sums;
    logic signed [31:0]             prev_i;
    logic signed [31:0]             prev_q;
    logic [31:0]                    neg_rotate;
    logic                           carr_data;
    logic                           dll_wide;
  } request_t;

  // Angle bits 31:15 rounded half up to 2^-16 cycle
  function automatic logic signed [15:0] round16(input logic [16:0] angle_top);
    round16 = angle_top[16:1] + 16'(angle_top[0]);
  endfunction

  // Half-cycle fold into [-1/4, 1/4) from the low 15 bits
  function automatic logic signed [15:0] fold(input logic [14:0] angle_low);
    fold = {angle_low[14], angle_low};
  endfunction

  // Request and step list

  logic                  accept;
  logic                  issue_active;
  logic     [STEP_W-1:0] issue_step;
  logic                  issue_last;
  request_t              request_q;
  logic                  pending_push_ready;
  // The queue's fill level and head valid are read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [       2:0] pending_count;
  logic                  pending_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  pending_t              pending_push;
  pending_t              pending_head;
  logic                  emit;

  assign issue_last = issue_step == STEP_W'(ISSUE_STEPS - 1);
  assign disc_core_ready = (!issue_active || issue_last) && pending_push_ready;
  assign accept = core_disc_valid && disc_core_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_step   <= '0;
    end else if (accept) begin
      issue_active <= 1'b1;
      issue_step   <= '0;
    end else if (issue_active) begin
      issue_active <= !issue_last;
      issue_step   <= issue_step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      request_q.sums <= core_disc_in.sums;
      request_q.prev_i <= core_disc_in.prev_i;
      request_q.prev_q <= core_disc_in.prev_q;
      request_q.neg_rotate <= -core_disc_in.rotate;
      request_q.carr_data <= core_disc_in.carr_data;
      request_q.dll_wide <= core_disc_in.dll_wide;
    end
  end

  // Tag and output choices wait here in request order
  assign pending_push.tag = core_disc_tag;
  assign pending_push.carr_disc = core_disc_in.carr_disc;
  assign pending_push.fll_data = core_disc_in.fll_data;
  assign pending_push.prev_valid = core_disc_in.prev_valid;

  csl_fifo #(
      .DEPTH(4),
      .WIDTH($bits(pending_t))
  ) u_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept),
      .push_ready(pending_push_ready),
      .push_data (pending_push),
      .pop_valid (pending_head_valid),
      .pop_ready (emit),
      .pop_data  (pending_head),
      .count     (pending_count),
      // disc_core_ready holds requests off through push_ready
      /* verilator lint_off PINCONNECTEMPTY */
      .full      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // CORDIC issue and results

  csl_sum_t           selected;
  logic               cordic_issue;
  logic               cordic_issue_rotate;
  logic signed [31:0] cordic_issue_u;
  logic signed [31:0] cordic_issue_v;
  logic        [31:0] cordic_issue_angle;
  logic        [ 1:0] cordic_issue_tag;
  logic               cordic_valid;
  logic signed [31:0] cordic_x;
  logic signed [31:0] cordic_y;
  logic        [31:0] cordic_z;
  logic signed [ 5:0] cordic_shift;
  logic               cordic_zero;
  logic        [ 1:0] cordic_tag;

  assign selected = request_q.carr_data ? request_q.sums[CSL_CORR_DATA]
                                        : request_q.sums[CSL_CORR_PROMPT];

  always_comb begin
    cordic_issue = 1'b0;
    cordic_issue_rotate = 1'b0;
    cordic_issue_u = 32'(selected.i);
    cordic_issue_v = 32'(selected.q);
    cordic_issue_angle = request_q.neg_rotate;
    cordic_issue_tag = OP_ROT;
    if (issue_active) begin
      unique case (issue_step)
        STEP_W'(STEP_ROT): begin
          cordic_issue = 1'b1;
          cordic_issue_rotate = 1'b1;
        end
        STEP_W'(STEP_VEC_CUR): begin
          cordic_issue = 1'b1;
          cordic_issue_tag = OP_VEC_CUR;
        end
        STEP_W'(STEP_VEC_PREV): begin
          cordic_issue = 1'b1;
          cordic_issue_u = request_q.prev_i;
          cordic_issue_v = request_q.prev_q;
          cordic_issue_angle = '0;
          cordic_issue_tag = OP_VEC_PREV;
        end
        default: ;
      endcase
    end
  end

  csl_loop_cordic #(
      .TAG_W(2)
  ) u_cordic (
      .clk               (clk),
      .rst_n             (rst_n),
      .disc_cordic_valid (cordic_issue),
      .disc_cordic_rotate(cordic_issue_rotate),
      .disc_cordic_u     (cordic_issue_u),
      .disc_cordic_v     (cordic_issue_v),
      .disc_cordic_angle (cordic_issue_angle),
      .disc_cordic_tag   (cordic_issue_tag),
      .cordic_disc_valid (cordic_valid),
      .cordic_disc_x     (cordic_x),
      .cordic_disc_y     (cordic_y),
      .cordic_disc_z     (cordic_z),
      .cordic_disc_shift (cordic_shift),
      .cordic_disc_zero  (cordic_zero),
      .cordic_disc_tag   (cordic_tag)
  );

  logic rot_done;
  logic vec_cur_done;
  logic vec_prev_done;

  assign rot_done = cordic_valid && cordic_tag == OP_ROT;
  assign vec_cur_done = cordic_valid && cordic_tag == OP_VEC_CUR;
  assign vec_prev_done = cordic_valid && cordic_tag == OP_VEC_PREV;

  // Angles: phase and FLL

  logic        [31:0] angle_cur_q;
  logic               zero_cur_q;
  logic               angle_valid_a1;
  logic        [16:0] angle_diff_a1;
  logic signed [15:0] phase_atan_q;
  logic               zero_prev_q;
  logic signed [15:0] freq_atan_q;

  always_ff @(posedge clk) begin
    if (vec_cur_done) begin
      angle_cur_q <= cordic_z;
      zero_cur_q  <= cordic_zero;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_valid_a1 <= 1'b0;
    end else begin
      angle_valid_a1 <= vec_prev_done;
    end
  end

  always_ff @(posedge clk) begin
    if (vec_prev_done) begin
      angle_diff_a1 <= 17'((angle_cur_q - cordic_z) >> 15);
      phase_atan_q  <= round16(angle_cur_q[31:15]);
      zero_prev_q   <= cordic_zero;
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid_a1) begin
      freq_atan_q <= round16(angle_diff_a1);
    end
  end

  // NB-DPD terms and gain compensation of the rotated prompt

  logic               nb_valid_p3;
  logic        [31:0] nb_num_p3;
  logic        [31:0] nb_den_p3;
  logic               nb_neg_q_p3;
  logic signed [31:0] prompt_i_q;
  logic signed [31:0] prompt_q_q;

  csl_loop_disc_rotated u_rotated (
      .clk                (clk),
      .rst_n              (rst_n),
      .rotated_valid      (rot_done),
      .rotated_x          (cordic_x),
      .rotated_y          (cordic_y),
      .rotated_shift      (cordic_shift),
      .rotated_nb_valid   (nb_valid_p3),
      .rotated_nb_num     (nb_num_p3),
      .rotated_nb_den     (nb_den_p3),
      .rotated_nb_negative(nb_neg_q_p3),
      .rotated_prompt_i   (prompt_i_q),
      .rotated_prompt_q   (prompt_q_q)
  );

  // Power issue and results

  logic                   power_issue;
  csl_sum_t               power_issue_sum;
  logic     [        2:0] power_issue_tag;
  logic                   power_valid;
  logic     [POWER_W-1:0] power_value;
  logic     [        2:0] power_tag;

  always_comb begin
    power_issue = issue_active;
    power_issue_sum = selected;
    power_issue_tag = POWER_SELECT;
    unique case (issue_step)
      STEP_W'(STEP_DLL_EARLY): begin
        power_issue_sum = request_q.sums[request_q.dll_wide?CSL_CORR_VERY_EARLY : CSL_CORR_EARLY];
        power_issue_tag = POWER_EARLY;
      end
      STEP_W'(STEP_DLL_LATE): begin
        power_issue_sum = request_q.sums[request_q.dll_wide?CSL_CORR_VERY_LATE : CSL_CORR_LATE];
        power_issue_tag = POWER_LATE;
      end
      STEP_W'(STEP_SELECT): ;
      STEP_W'(STEP_VERY_EARLY): begin
        power_issue_sum = request_q.sums[CSL_CORR_VERY_EARLY];
        power_issue_tag = POWER_VERY_EARLY;
      end
      STEP_W'(STEP_PROMPT): begin
        power_issue_sum = request_q.sums[CSL_CORR_PROMPT];
        power_issue_tag = POWER_PROMPT;
      end
      STEP_W'(STEP_VERY_LATE): begin
        power_issue_sum = request_q.sums[CSL_CORR_VERY_LATE];
        power_issue_tag = POWER_VERY_LATE;
      end
      default: power_issue = 1'b0;
    endcase
  end

  csl_loop_disc_power #(
      .TAG_W(3)
  ) u_power (
      .clk             (clk),
      .rst_n           (rst_n),
      .disc_power_valid(power_issue),
      .disc_power_sum  (power_issue_sum),
      .disc_power_tag  (power_issue_tag),
      .power_disc_valid(power_valid),
      .power_disc_power(power_value),
      .power_disc_tag  (power_tag)
  );

  logic [POWER_W-1:0] power_early_q;
  logic [POWER_W-1:0] power_very_early_q;
  logic [POWER_W-1:0] power_prompt_q;
  logic [       31:0] prompt_power_q;

  always_ff @(posedge clk) begin
    if (power_valid && power_tag == POWER_EARLY) begin
      power_early_q <= power_value;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid && power_tag == POWER_SELECT) begin
      prompt_power_q <= 32'(power_value >> 16);
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid && power_tag == POWER_VERY_EARLY) begin
      power_very_early_q <= power_value;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid && power_tag == POWER_PROMPT) begin
      power_prompt_q <= power_value;
    end
  end

  // BOC check, each 48-bit compare split into two halves

  logic boc_valid_b1;
  logic early_above_high_b1;
  logic early_equal_high_b1;
  logic early_above_low_b1;
  logic late_above_high_b1;
  logic late_equal_high_b1;
  logic late_above_low_b1;
  logic boc_false_lock_q;
  logic late_done;

  assign late_done = power_valid && power_tag == POWER_VERY_LATE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boc_valid_b1 <= 1'b0;
    end else begin
      boc_valid_b1 <= late_done;
    end
  end

  always_ff @(posedge clk) begin
    if (late_done) begin
      early_above_high_b1 <= power_very_early_q[47:24] > power_prompt_q[47:24];
      early_equal_high_b1 <= power_very_early_q[47:24] == power_prompt_q[47:24];
      early_above_low_b1  <= power_very_early_q[23:0] > power_prompt_q[23:0];
      late_above_high_b1  <= power_value[47:24] > power_prompt_q[47:24];
      late_equal_high_b1  <= power_value[47:24] == power_prompt_q[47:24];
      late_above_low_b1   <= power_value[23:0] > power_prompt_q[23:0];
    end
  end

  always_ff @(posedge clk) begin
    if (boc_valid_b1) begin
      boc_false_lock_q <= early_above_high_b1 || (early_equal_high_b1 && early_above_low_b1)
                       || late_above_high_b1 || (late_equal_high_b1 && late_above_low_b1);
    end
  end

  // DLL normalised powers

  logic                                dll_done;
  logic                                dll_valid_l1;
  logic        [          POWER_W-1:0] dll_early_l1;
  logic        [          POWER_W-1:0] dll_late_l1;
  logic        [CSL_LOOP_BITLEN_W-1:0] dll_length_l1;
  logic        [                  4:0] dll_shift_l1;
  logic                                dll_valid_l2;
  logic        [            DLL_W-1:0] dll_early_l2;
  logic        [            DLL_W-1:0] dll_late_l2;
  logic                                dll_valid_l3;
  logic signed [              DLL_W:0] dll_diff_l3;
  logic        [              DLL_W:0] dll_sum_l3;
  logic                                dll_valid_l4;
  logic        [              DLL_W:0] dll_num_l4;
  logic        [              DLL_W:0] dll_den_l4;
  logic                                dll_neg_l4;

  assign dll_done = power_valid && power_tag == POWER_LATE;
  assign dll_shift_l1 = dll_length_l1 > CSL_LOOP_BITLEN_W'(DLL_W) ?
      5'(dll_length_l1 - CSL_LOOP_BITLEN_W'(DLL_W)) : 5'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dll_valid_l1 <= 1'b0;
      dll_valid_l2 <= 1'b0;
      dll_valid_l3 <= 1'b0;
      dll_valid_l4 <= 1'b0;
    end else begin
      dll_valid_l1 <= dll_done;
      dll_valid_l2 <= dll_valid_l1;
      dll_valid_l3 <= dll_valid_l2;
      dll_valid_l4 <= dll_valid_l3;
    end
  end

  always_ff @(posedge clk) begin
    if (dll_done) begin
      dll_early_l1  <= power_early_q;
      dll_late_l1   <= power_value;
      dll_length_l1 <= csl_loop_bitlen(power_early_q | power_value);
    end
  end

  always_ff @(posedge clk) begin
    if (dll_valid_l1) begin
      dll_early_l2 <= DLL_W'(dll_early_l1 >> dll_shift_l1);
      dll_late_l2  <= DLL_W'(dll_late_l1 >> dll_shift_l1);
    end
  end

  always_ff @(posedge clk) begin
    if (dll_valid_l2) begin
      dll_diff_l3 <= $signed({1'b0, dll_early_l2}) - $signed({1'b0, dll_late_l2});
      dll_sum_l3  <= (DLL_W + 1)'(dll_early_l2) + (DLL_W + 1)'(dll_late_l2);
    end
  end

  always_ff @(posedge clk) begin
    if (dll_valid_l3) begin
      dll_num_l4 <= dll_diff_l3[DLL_W] ? -dll_diff_l3 : dll_diff_l3;
      dll_den_l4 <= dll_sum_l3;
      dll_neg_l4 <= dll_diff_l3[DLL_W];
    end
  end

  // Divider, shared by NB-DPD and the DLL in consecutive cycles

  logic        div_issue;
  logic [31:0] div_issue_num;
  logic [31:0] div_issue_den;
  logic [ 1:0] div_issue_tag;
  logic        div_valid;
  logic [16:0] div_quotient;
  logic [ 1:0] div_tag;

  assign div_issue = nb_valid_p3 || dll_valid_l4;
  assign div_issue_num = nb_valid_p3 ? nb_num_p3 : 32'(dll_num_l4);
  assign div_issue_den = nb_valid_p3 ? nb_den_p3 : 32'(dll_den_l4);
  assign div_issue_tag = nb_valid_p3 ? {1'b0, nb_neg_q_p3} : {1'b1, dll_neg_l4};

  csl_loop_div #(
      .TAG_W(2)
  ) u_div (
      .clk              (clk),
      .rst_n            (rst_n),
      .disc_div_valid   (div_issue),
      .disc_div_num     (div_issue_num),
      .disc_div_den     (div_issue_den),
      .disc_div_tag     (div_issue_tag),
      .div_disc_valid   (div_valid),
      .div_disc_quotient(div_quotient),
      .div_disc_tag     (div_tag)
  );

  // Signed result (q + 1) >> 1 in one add: for a negative result the
  // complement ~q = -q - 1 gives floor(-q / 2) = -((q + 1) >> 1).
  logic signed [17:0] div_signed;
  logic signed [15:0] div_rounded;
  logic        [16:0] div_saturated;
  logic signed [15:0] phase_nbdpd_q;

  assign div_saturated = div_tag[1] && (div_quotient[16] || &div_quotient[15:0])
                       ? 17'd65534 : div_quotient;
  assign div_signed = div_tag[0] ? ~$signed({1'b0, div_saturated}) : $signed({1'b0, div_saturated});
  assign div_rounded = 16'((div_signed + 18'sd1) >>> 1);

  always_ff @(posedge clk) begin
    if (div_valid && !div_tag[1]) begin
      phase_nbdpd_q <= div_rounded;
    end
  end

  // Output assembly when the DLL division lands

  logic signed [15:0] phase_err;
  logic signed [15:0] freq_err;

  assign emit = div_valid && div_tag[1];

  always_comb begin
    unique case (pending_head.carr_disc)
      CSL_DISC_COSTAS: phase_err = fold(phase_atan_q[14:0]);
      CSL_DISC_NBDPD:  phase_err = phase_nbdpd_q;
      default:         phase_err = phase_atan_q;
    endcase
    if (zero_cur_q) phase_err = '0;
    freq_err = pending_head.fll_data ? fold(freq_atan_q[14:0]) : freq_atan_q;
    if (!pending_head.prev_valid || zero_cur_q || zero_prev_q) freq_err = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_core_valid <= 1'b0;
    end else begin
      disc_core_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      disc_core_tag <= pending_head.tag;
      disc_core_out.phase_err <= phase_err;
      disc_core_out.freq_err <= freq_err;
      disc_core_out.code_err <= div_rounded;
      disc_core_out.boc_false_lock <= boc_false_lock_q;
      disc_core_out.prompt_i <= prompt_i_q;
      disc_core_out.prompt_q <= prompt_q_q;
      disc_core_out.prompt_power <= prompt_power_q;
    end
  end

endmodule
