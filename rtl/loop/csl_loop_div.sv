// Pipelined restoring divider of the discriminator datapath, one division
// per cycle. It returns floor(n * 2^16 / d) for n <= d, after both are shifted
// right together until d fits 24 bits, and 0 for d = 0. Each of the 17
// quotient stages holds one 26-bit subtract.
module csl_loop_div
  import csl_loop_disc_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             disc_div_valid,
    input  logic [     31:0] disc_div_num,
    input  logic [     31:0] disc_div_den,
    input  logic [TAG_W-1:0] disc_div_tag,
    output logic             div_disc_valid,
    output logic [     16:0] div_disc_quotient,
    output logic [TAG_W-1:0] div_disc_tag
);

  localparam int unsigned WIDTH = 32;
  localparam int unsigned DEN_BITS = 24;
  localparam int unsigned QUOTIENT_BITS = 17;

  // Stage 1: length of the divisor
  logic                         valid_s1;
  logic [            TAG_W-1:0] tag_s1;
  logic [            WIDTH-1:0] num_s1;
  logic [            WIDTH-1:0] den_s1;
  logic [CSL_LOOP_BITLEN_W-1:0] length_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= disc_div_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (disc_div_valid) begin
      tag_s1 <= disc_div_tag;
      num_s1 <= disc_div_num;
      den_s1 <= disc_div_den;
      length_s1 <= csl_loop_bitlen(48'(disc_div_den));
    end
  end

  // Stage 2: common right shift
  logic                valid_s2;
  logic [   TAG_W-1:0] tag_s2;
  logic [DEN_BITS-1:0] num_s2;
  logic [DEN_BITS-1:0] den_s2;
  logic                zero_s2;
  logic [         3:0] shift_s1;

  assign shift_s1 = length_s1 > CSL_LOOP_BITLEN_W'(DEN_BITS) ? 4'(length_s1 - CSL_LOOP_BITLEN_W'(DEN_BITS)) : 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2  <= tag_s1;
      num_s2  <= DEN_BITS'(num_s1 >> shift_s1);
      den_s2  <= DEN_BITS'(den_s1 >> shift_s1);
      zero_s2 <= length_s1 == '0;
    end
  end

  // Quotient stages, most significant bit first
  logic                     valid_q   [QUOTIENT_BITS+1];
  logic [        TAG_W-1:0] tag_q     [QUOTIENT_BITS+1];
  logic                     zero_q    [QUOTIENT_BITS+1];
  logic [     DEN_BITS-1:0] den_q     [QUOTIENT_BITS+1];
  logic [     DEN_BITS-1:0] rem_q     [QUOTIENT_BITS+1];
  logic [QUOTIENT_BITS-1:0] quotient_q[QUOTIENT_BITS+1];

  assign valid_q[0] = valid_s2;
  assign tag_q[0] = tag_s2;
  assign zero_q[0] = zero_s2;
  assign den_q[0] = den_s2;
  assign rem_q[0] = num_s2;
  assign quotient_q[0] = '0;

  for (genvar j = 0; j < QUOTIENT_BITS; j++) begin : g_quotient
    logic [  DEN_BITS:0] partial;
    logic [DEN_BITS+1:0] difference;
    logic                bit_set;

    // The first stage compares n with d itself, the later ones the doubled remainder
    if (j == 0) begin : g_first
      assign partial = {1'b0, rem_q[j]};
    end else begin : g_next
      assign partial = {rem_q[j], 1'b0};
    end
    assign difference = {1'b0, partial} - {2'b00, den_q[j]};
    assign bit_set = !difference[DEN_BITS+1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[j+1] <= 1'b0;
      end else begin
        valid_q[j+1] <= valid_q[j];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[j]) begin
        tag_q[j+1] <= tag_q[j];
        zero_q[j+1] <= zero_q[j];
        den_q[j+1] <= den_q[j];
        rem_q[j+1] <= bit_set ? DEN_BITS'(difference) : DEN_BITS'(partial);
        quotient_q[j+1] <= {quotient_q[j][QUOTIENT_BITS-2:0], bit_set};
      end
    end
  end

  // Outputs
  assign div_disc_valid = valid_q[QUOTIENT_BITS];
  assign div_disc_quotient = zero_q[QUOTIENT_BITS] ? '0 : quotient_q[QUOTIENT_BITS];
  assign div_disc_tag = tag_q[QUOTIENT_BITS];

endmodule
