// One adaptive complex notch of input conditioning.
// A sample is filtered in one cycle with the prediction w that the previous
// sample left, the AR state and the estimate z are updated in the next two,
// and a two-stage multiplier then forms the four real products of the next w
// over five cycles. The whole pass takes nine cycles, inside the ten of a
// sample.
module csl_ic_notch
  import csl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         front_notch_valid,
    input  logic signed [CSL_COND_W-1:0] front_notch_x_i,
    input  logic signed [CSL_COND_W-1:0] front_notch_x_q,
    input  logic                         front_notch_enable,
    input  logic                         front_notch_freeze,
    input  logic        [           2:0] front_notch_pole,
    input  logic        [           3:0] front_notch_step,
    output logic signed [CSL_COND_W-1:0] notch_front_y_i,
    output logic signed [CSL_COND_W-1:0] notch_front_y_q,
    output logic        [          31:0] notch_host_estimate
);

  localparam int unsigned Z_W = 16;
  localparam int unsigned STATE_W = 20;
  localparam int unsigned W_W = 23;
  localparam int unsigned DIFF_W = 24;
  localparam int unsigned SUM_W = 25;
  localparam int unsigned TERM_W = CSL_COND_W + 2;
  localparam int unsigned PRODUCT_W = Z_W + STATE_W;
  localparam int unsigned Z_FRAC = 14;
  localparam int unsigned PHASE_W = 4;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(8);
  localparam int unsigned LOW_W = 7;
  localparam int unsigned MID_W = 7;
  localparam int unsigned HIGH_W = STATE_W - MID_W - LOW_W;
  localparam int unsigned HIGH_PART_W = Z_W + HIGH_W;
  localparam int unsigned MID_PART_W = Z_W + MID_W + 1;
  localparam int unsigned LOW_PART_W = Z_W + LOW_W + 1;

  function automatic logic signed [CSL_COND_W-1:0] saturate_out(
      input logic signed [DIFF_W-1:0] value);
    if (value > DIFF_W'(2 ** (CSL_COND_W - 1) - 1)) begin
      saturate_out = {1'b0, {(CSL_COND_W - 1) {1'b1}}};
    end else if (value < -DIFF_W'(2 ** (CSL_COND_W - 1))) begin
      saturate_out = {1'b1, {(CSL_COND_W - 1) {1'b0}}};
    end else begin
      saturate_out = CSL_COND_W'(value);
    end
  endfunction

  function automatic logic signed [STATE_W-1:0] saturate_state(
      input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (STATE_W - 1) - 1)) begin
      saturate_state = {1'b0, {(STATE_W - 1) {1'b1}}};
    end else if (value < -SUM_W'(2 ** (STATE_W - 1))) begin
      saturate_state = {1'b1, {(STATE_W - 1) {1'b0}}};
    end else begin
      saturate_state = STATE_W'(value);
    end
  endfunction

  function automatic logic signed [Z_W-1:0] saturate_z(input logic signed [Z_W:0] value);
    if (value[Z_W] != value[Z_W-1]) begin
      saturate_z = {value[Z_W], {(Z_W - 1) {!value[Z_W]}}};
    end else begin
      saturate_z = Z_W'(value);
    end
  endfunction

  logic signed [    Z_W-1:0] z_r;
  logic signed [    Z_W-1:0] z_i;
  logic signed [STATE_W-1:0] state_i;
  logic signed [STATE_W-1:0] state_q;
  logic signed [    W_W-1:0] w_i;
  logic signed [    W_W-1:0] w_q;

  // Filter
  // The output is x - (w >>> POLE); the new AR state adds w to that one cycle
  // later, so no stage holds two adds in series.
  logic signed [    W_W-1:0] w_shift_i;
  logic signed [    W_W-1:0] w_shift_q;
  logic signed [ DIFF_W-1:0] diff_i;
  logic signed [ DIFF_W-1:0] diff_q;
  logic                      filtered;
  logic                      adapt;
  logic signed [ DIFF_W-1:0] diff_i_f;
  logic signed [ DIFF_W-1:0] diff_q_f;
  logic                      clear;
  logic        [        3:0] step_f;

  // The shifted prediction is registered every cycle, so the filter cycle
  // starts its subtract from a flop. This holds because the pole is latched
  // and w is final at least one cycle before the sample (see the checker).
  always_ff @(posedge clk) begin
    w_shift_i <= w_i >>> front_notch_pole;
    w_shift_q <= w_q >>> front_notch_pole;
  end

  assign diff_i = DIFF_W'(front_notch_x_i) - DIFF_W'(w_shift_i);
  assign diff_q = DIFF_W'(front_notch_x_q) - DIFF_W'(w_shift_q);
  assign clear  = front_notch_valid && !front_notch_enable;

  always_ff @(posedge clk) begin
    if (front_notch_valid) begin
      notch_front_y_i <= front_notch_enable ? saturate_out(diff_i) : front_notch_x_i;
      notch_front_y_q <= front_notch_enable ? saturate_out(diff_q) : front_notch_x_q;
      diff_i_f <= diff_i;
      diff_q_f <= diff_q;
      step_f <= front_notch_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered <= 1'b0;
      adapt <= 1'b0;
    end else begin
      filtered <= front_notch_valid && front_notch_enable;
      adapt <= front_notch_valid && front_notch_enable && !front_notch_freeze;
    end
  end

  // AR state and adaptation terms
  // The signs come from the state before this sample's update.
  logic                     adapt_t;
  logic signed [TERM_W-1:0] term_r;
  logic signed [TERM_W-1:0] term_i;
  logic signed [TERM_W-1:0] out_i;
  logic signed [TERM_W-1:0] out_q;

  assign out_i = TERM_W'(notch_front_y_i);
  assign out_q = TERM_W'(notch_front_y_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_i <= '0;
      state_q <= '0;
    end else if (clear) begin
      state_i <= '0;
      state_q <= '0;
    end else if (filtered) begin
      state_i <= saturate_state(SUM_W'(diff_i_f) + SUM_W'(w_i));
      state_q <= saturate_state(SUM_W'(diff_q_f) + SUM_W'(w_q));
    end
  end

  always_ff @(posedge clk) begin
    if (adapt) begin
      term_r <= (state_i[STATE_W-1] ? -out_i : out_i) + (state_q[STATE_W-1] ? -out_q : out_q);
      term_i <= (state_i[STATE_W-1] ? -out_q : out_q) - (state_q[STATE_W-1] ? -out_i : out_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_t <= 1'b0;
    end else begin
      adapt_t <= adapt;
    end
  end

  // Estimate
  logic signed [Z_W-1:0] z_r_step;
  logic signed [Z_W-1:0] z_i_step;
  logic signed [Z_W-1:0] z_r_next;
  logic signed [Z_W-1:0] z_i_next;

  assign z_r_step = saturate_z((Z_W + 1)'(z_r) + (Z_W + 1)'(term_r >>> step_f));
  assign z_i_step = saturate_z((Z_W + 1)'(z_i) + (Z_W + 1)'(term_i >>> step_f));

  always_comb begin
    if (clear) begin
      z_r_next = '0;
      z_i_next = '0;
    end else if (adapt_t) begin
      z_r_next = z_r_step;
      z_i_next = z_i_step;
    end else begin
      z_r_next = z_r;
      z_i_next = z_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_r <= '0;
      z_i <= '0;
    end else if (clear) begin
      z_r <= '0;
      z_i <= '0;
    end else if (adapt_t) begin
      z_r <= z_r_step;
      z_i <= z_i_step;
    end
  end

  assign notch_host_estimate = {z_i, z_r};

  // Product sequence
  // Phase 1 follows the filter cycle and phase 2 updates the estimate. Phases
  // 3 to 6 then issue z_r a_i, z_i a_q, z_r a_q and z_i a_i, each product
  // taking two cycles.
  logic        [    PHASE_W-1:0] phase;
  logic        [    PHASE_W-1:0] phase_next;
  logic                          pick_z_i;
  logic                          pick_state_q;
  logic signed [        Z_W-1:0] factor_z;
  logic signed [    STATE_W-1:0] factor_state;
  logic signed [     HIGH_W-1:0] state_high;
  logic signed [        MID_W:0] state_mid;
  logic signed [        LOW_W:0] state_low;
  logic signed [HIGH_PART_W-1:0] partial_high;
  logic signed [ MID_PART_W-1:0] partial_mid;
  logic signed [ LOW_PART_W-1:0] partial_low;
  logic signed [  PRODUCT_W-1:0] product;
  logic signed [  PRODUCT_W-1:0] first_product;
  logic                          issue;
  logic                          sum;
  logic                          load_w_i;
  logic                          load_w_q;

  always_comb begin
    if (front_notch_valid && front_notch_enable) begin
      phase_next = PHASE_W'(1);
    end else if (phase == PHASE_LAST) begin
      phase_next = '0;
    end else if (phase != '0) begin
      phase_next = phase + 1'b1;
    end else begin
      phase_next = '0;
    end
  end

  // The prediction loads are decoded a cycle ahead, so the 36-bit adds into
  // w see a flop as their enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      load_w_i <= 1'b0;
      load_w_q <= 1'b0;
    end else begin
      phase <= phase_next;
      load_w_i <= phase_next == PHASE_W'(6);
      load_w_q <= phase_next == PHASE_LAST;
    end
  end

  assign pick_z_i = phase_next == PHASE_W'(4) || phase_next == PHASE_W'(6);
  assign pick_state_q = phase_next == PHASE_W'(4) || phase_next == PHASE_W'(5);
  assign issue = phase >= PHASE_W'(3) && phase <= PHASE_W'(6);
  assign sum = phase >= PHASE_W'(4) && phase <= PHASE_W'(7);

  // The operands are registered for the phase ahead, so the multiplier starts
  // from flops. The estimate is taken as it is being written, because phase
  // 3 needs the z that phase 2 updates.
  always_ff @(posedge clk) begin
    factor_z <= pick_z_i ? z_i_next : z_r_next;
    factor_state <= pick_state_q ? state_q : state_i;
  end

  // Split multiply
  // The 16x20 product is too deep for one cycle, so the state is cut into a
  // signed high part and unsigned middle and low parts, and the three partial
  // products are added in the next cycle. Two parts left a 16x11 multiply
  // that still missed the clock.
  assign state_high = factor_state[STATE_W-1:MID_W+LOW_W];
  assign state_mid  = {1'b0, factor_state[MID_W+LOW_W-1:LOW_W]};
  assign state_low  = {1'b0, factor_state[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    if (issue) begin
      partial_high <= HIGH_PART_W'(factor_z) * HIGH_PART_W'(state_high);
      partial_mid  <= MID_PART_W'(factor_z) * MID_PART_W'(state_mid);
      partial_low  <= LOW_PART_W'(factor_z) * LOW_PART_W'(state_low);
    end
  end

  always_ff @(posedge clk) begin
    if (sum) begin
      product <= (PRODUCT_W'(partial_high) <<< (MID_W + LOW_W)) +
          (PRODUCT_W'(partial_mid) <<< LOW_W) + PRODUCT_W'(partial_low);
    end
  end

  // Prediction, one component every two products
  always_ff @(posedge clk) begin
    if (phase == PHASE_W'(5) || phase == PHASE_W'(7)) begin
      first_product <= product;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_i <= '0;
      w_q <= '0;
    end else if (clear) begin
      w_i <= '0;
      w_q <= '0;
    end else if (load_w_i) begin
      w_i <= W_W'(((PRODUCT_W + 1)'(first_product) - (PRODUCT_W + 1)'(product)) >>> Z_FRAC);
    end else if (load_w_q) begin
      w_q <= W_W'(((PRODUCT_W + 1)'(first_product) + (PRODUCT_W + 1)'(product)) >>> Z_FRAC);
    end
  end

endmodule
