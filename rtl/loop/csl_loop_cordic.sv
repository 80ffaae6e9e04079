// Pipelined CORDIC of the discriminator datapath, one operation per cycle.
// Four front stages normalise the input pair so that its larger component
// fills 28 bits, set the start angle and turn the vector into the
// convergence range. Twenty stages then run one iteration each, in vectoring
// or rotation mode as each operation asks.
module csl_loop_cordic
  import csl_loop_disc_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    disc_cordic_valid,
    input  logic                    disc_cordic_rotate,
    input  logic signed [     31:0] disc_cordic_u,
    input  logic signed [     31:0] disc_cordic_v,
    input  logic        [     31:0] disc_cordic_angle,
    input  logic        [TAG_W-1:0] disc_cordic_tag,
    output logic                    cordic_disc_valid,
    output logic signed [     31:0] cordic_disc_x,
    output logic signed [     31:0] cordic_disc_y,
    output logic        [     31:0] cordic_disc_z,
    output logic signed [      5:0] cordic_disc_shift,
    output logic                    cordic_disc_zero,
    output logic        [TAG_W-1:0] cordic_disc_tag
);

  localparam int unsigned ITERATIONS = 20;
  localparam int unsigned WIDTH = 32;
  localparam int unsigned NORM_BITS = 28;

  // round(atan(2^-i) / (2 pi) * 2^32)
  localparam logic [WIDTH-1:0] ANGLE[ITERATIONS] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304
  };

  typedef struct packed {
    logic             rotate;
    logic [TAG_W-1:0] tag;
  } cordic_ctl_t;

  typedef struct packed {
    logic signed [WIDTH-1:0] x;
    logic signed [WIDTH-1:0] y;
    logic [WIDTH-1:0]        z;
  } cordic_vec_t;

  // Sum of two words as two halves, the upper half added for both carries so
  // that the lower half's carry only selects. A whole-word carry chain with
  // the pick behind it left no margin at the slow corner.
  localparam int unsigned HALF = WIDTH / 2;

  function automatic logic [WIDTH-1:0] add_split(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b,
                                                 logic carry_in);
    logic [HALF:0]         low;
    logic [WIDTH-HALF-1:0] high_carry;
    logic [WIDTH-HALF-1:0] high_plain;
    low = {1'b0, a[HALF-1:0]} + {1'b0, b[HALF-1:0]} + (HALF + 1)'(carry_in);
    high_plain = a[WIDTH-1:HALF] + b[WIDTH-1:HALF];
    high_carry = a[WIDTH-1:HALF] + b[WIDTH-1:HALF] + 1'b1;
    return {low[HALF] ? high_carry : high_plain, low[HALF-1:0]};
  endfunction

  // Stage 1: magnitudes
  logic                    valid_s1;
  cordic_ctl_t             ctl_s1;
  logic signed [WIDTH-1:0] u_s1;
  logic signed [WIDTH-1:0] v_s1;
  logic        [WIDTH-1:0] magnitude_or_s1;
  logic        [WIDTH-1:0] angle_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= disc_cordic_valid;
    end
  end

  // The pair is ORed rather than compared because bitlen(|u| | |v|) is
  // bitlen(max(|u|, |v|)), which saves a 32-bit compare in this stage.
  always_ff @(posedge clk) begin
    if (disc_cordic_valid) begin
      ctl_s1.rotate <= disc_cordic_rotate;
      ctl_s1.tag <= disc_cordic_tag;
      u_s1 <= disc_cordic_u;
      v_s1 <= disc_cordic_v;
      magnitude_or_s1 <= (disc_cordic_u[WIDTH-1] ? -disc_cordic_u : disc_cordic_u)
                       | (disc_cordic_v[WIDTH-1] ? -disc_cordic_v : disc_cordic_v);
      angle_s1 <= disc_cordic_angle;
    end
  end

  // Stage 2: leading one
  logic                                valid_s2;
  cordic_ctl_t                         ctl_s2;
  logic signed [            WIDTH-1:0] u_s2;
  logic signed [            WIDTH-1:0] v_s2;
  logic        [CSL_LOOP_BITLEN_W-1:0] length_s2;
  logic        [            WIDTH-1:0] angle_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      ctl_s2 <= ctl_s1;
      u_s2 <= u_s1;
      v_s2 <= v_s1;
      length_s2 <= csl_loop_bitlen(48'(magnitude_or_s1));
      angle_s2 <= angle_s1;
    end
  end

  // Stage 3: normalising shift and rotation quadrant
  logic                    valid_s3;
  cordic_ctl_t             ctl_s3;
  logic signed [WIDTH-1:0] u_s3;
  logic signed [WIDTH-1:0] v_s3;
  logic signed [      5:0] shift_s3;
  logic                    zero_s3;
  logic        [      1:0] quadrant_s3;
  logic        [WIDTH-1:0] angle_s3;
  logic                    left_s2;
  logic        [      4:0] left_amount_s2;
  logic        [      2:0] right_amount_s2;

  assign left_s2 = length_s2 <= CSL_LOOP_BITLEN_W'(NORM_BITS);
  assign left_amount_s2 = 5'(CSL_LOOP_BITLEN_W'(NORM_BITS) - length_s2);
  assign right_amount_s2 = 3'(length_s2 - CSL_LOOP_BITLEN_W'(NORM_BITS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  // A rotation by a is a quarter-turn count q = a[31:30] + a[29] and a
  // residual a[29:0] taken as a signed 30-bit value in [-1/8, 1/8) cycle.
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      ctl_s3 <= ctl_s2;
      u_s3 <= left_s2 ? u_s2 <<< left_amount_s2 : u_s2 >>> right_amount_s2;
      v_s3 <= left_s2 ? v_s2 <<< left_amount_s2 : v_s2 >>> right_amount_s2;
      shift_s3 <= 6'(CSL_LOOP_BITLEN_W'(NORM_BITS) - length_s2);
      zero_s3 <= length_s2 == '0;
      quadrant_s3 <= angle_s2[31:30] + 2'(angle_s2[29]);
      angle_s3 <= ctl_s2.rotate ? {{2{angle_s2[29]}}, angle_s2[29:0]} : angle_s2;
    end
  end

  // Stage 4: turn into the convergence range
  logic              valid_s4;
  cordic_ctl_t       ctl_s4;
  logic signed [5:0] shift_s4;
  logic              zero_s4;
  cordic_vec_t       vec_s4;
  cordic_vec_t       turned_s3;

  always_comb begin
    turned_s3.x = u_s3;
    turned_s3.y = v_s3;
    turned_s3.z = angle_s3;
    if (ctl_s3.rotate) begin
      unique case (quadrant_s3)
        2'd1: begin
          turned_s3.x = -v_s3;
          turned_s3.y = u_s3;
        end
        2'd2: begin
          turned_s3.x = -u_s3;
          turned_s3.y = -v_s3;
        end
        2'd3: begin
          turned_s3.x = v_s3;
          turned_s3.y = -u_s3;
        end
        default: ;
      endcase
    end else if (u_s3[WIDTH-1]) begin
      turned_s3.x = -u_s3;
      turned_s3.y = -v_s3;
      turned_s3.z = {~angle_s3[WIDTH-1], angle_s3[WIDTH-2:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      ctl_s4   <= ctl_s3;
      shift_s4 <= shift_s3;
      zero_s4  <= zero_s3;
      vec_s4   <= turned_s3;
    end
  end

  // Iterations
  logic              valid_it[ITERATIONS+1];
  cordic_ctl_t       ctl_it  [ITERATIONS+1];
  logic signed [5:0] shift_it[ITERATIONS+1];
  logic              zero_it [ITERATIONS+1];
  cordic_vec_t       vec_it  [ITERATIONS+1];

  assign valid_it[0] = valid_s4;
  assign ctl_it[0]   = ctl_s4;
  assign shift_it[0] = shift_s4;
  assign zero_it[0]  = zero_s4;
  assign vec_it[0]   = vec_s4;

  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    logic                    clockwise;
    logic signed [WIDTH-1:0] x_step;
    logic signed [WIDTH-1:0] y_step;
    cordic_vec_t             clockwise_vec;
    cordic_vec_t             counter_vec;
    cordic_vec_t             pick_clockwise;

    assign clockwise = ctl_it[i].rotate ? vec_it[i].z[WIDTH-1] : !vec_it[i].y[WIDTH-1];
    assign x_step = vec_it[i].x >>> i;
    assign y_step = vec_it[i].y >>> i;

    // Both directions are added in parallel and the direction only picks the
    // result, because it fans out to all 96 bits and would otherwise sit in
    // front of the carry chains. The pick is an AND-OR rather than a mux so
    // that synthesis does not fold the two adders back into one add-subtract.
    assign clockwise_vec.x = add_split(vec_it[i].x, y_step, 1'b0);
    assign clockwise_vec.y = add_split(vec_it[i].y, ~x_step, 1'b1);
    assign clockwise_vec.z = add_split(vec_it[i].z, ANGLE[i], 1'b0);
    assign counter_vec.x = add_split(vec_it[i].x, ~y_step, 1'b1);
    assign counter_vec.y = add_split(vec_it[i].y, x_step, 1'b0);
    assign counter_vec.z = add_split(vec_it[i].z, ~ANGLE[i], 1'b1);
    assign pick_clockwise = {$bits(cordic_vec_t){clockwise}};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_it[i+1] <= 1'b0;
      end else begin
        valid_it[i+1] <= valid_it[i];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_it[i]) begin
        ctl_it[i+1]   <= ctl_it[i];
        shift_it[i+1] <= shift_it[i];
        zero_it[i+1]  <= zero_it[i];
        vec_it[i+1]   <= (clockwise_vec & pick_clockwise) | (counter_vec & ~pick_clockwise);
      end
    end
  end

  // Outputs
  assign cordic_disc_valid = valid_it[ITERATIONS];
  assign cordic_disc_x = vec_it[ITERATIONS].x;
  assign cordic_disc_y = vec_it[ITERATIONS].y;
  assign cordic_disc_z = vec_it[ITERATIONS].z;
  assign cordic_disc_shift = shift_it[ITERATIONS];
  assign cordic_disc_zero = zero_it[ITERATIONS];
  assign cordic_disc_tag = ctl_it[ITERATIONS].tag;

endmodule
