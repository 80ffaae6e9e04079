# m31: order of the two halves of the span product in the loop filters
[options]
mode prove
# Ten steps hold a whole span batch, from the first issue to both terms landing,
# so the swapped terms at its end follow from the cut products inside it.
depth 10

[engines]
smtbmc bitwuzla

[script]
# Flops without a reset start equal in both copies
read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/loop/csl_loop_pkg.sv {gold}/rtl/loop/csl_loop_disc_pkg.sv {gold}/rtl/loop/csl_loop_gain_select.sv {gold}/rtl/loop/csl_loop_mul.sv {gold}/rtl/loop/csl_loop_sum_select.sv {gold}/rtl/loop/csl_loop_add.sv {gold}/rtl/loop/csl_loop_calc.sv --top csl_loop_calc
hierarchy -top csl_loop_calc
proc
flatten
setundef -zero -init
setattr -set keep 1 w:term w:u_mul.* w:u_add.a_q w:u_add.b_q w:state w:batch w:add_op w:mul_issue w:mul_count w:mul_pending w:residual_rate w:residual_span
rename csl_loop_calc gold
design -stash gold

read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/loop/csl_loop_pkg.sv {gate}/rtl/loop/csl_loop_disc_pkg.sv {gate}/rtl/loop/csl_loop_gain_select.sv {gate}/rtl/loop/csl_loop_mul.sv {gate}/rtl/loop/csl_loop_sum_select.sv {gate}/rtl/loop/csl_loop_add.sv {gate}/rtl/loop/csl_loop_calc.sv --top csl_loop_calc
hierarchy -top csl_loop_calc
proc
flatten
setundef -zero -init
setattr -set keep 1 w:term w:u_mul.* w:u_add.a_q w:u_add.b_q w:state w:batch w:add_op w:mul_issue w:mul_count w:mul_pending w:residual_rate w:residual_span
rename csl_loop_calc gate
design -stash gate

# Outputs and flops compared
# Every output and every flop is compared except the terms, the data stages of
# the multiplier and the operands held in the adder. Those differ between the
# copies during and after the span batch, and m31_top.sv relates them instead.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -shared -dff gold/w:* gate/w:* %u w:term w:u_mul.a_s1 %u w:u_mul.b_s1 %u w:u_mul.shift_s1 %u w:u_mul.low_s2 %u w:u_mul.high_s2 %u w:u_mul.shift_s2 %u w:u_mul.product_s3 %u w:u_mul.shift_s3 %u w:u_mul.mul_seq_term %u w:u_add.a_q %u w:u_add.b_q %u %d
miter -equiv -flatten gold gate miter

# Signals for the invariants
# Compared flops come out of the miter as gold_<name>, the others keep their
# hierarchical names because they are marked keep.
cd miter
rename gold.term gold_term
rename gate.term gate_term
rename gold.u_mul.a_s1 gold_a_s1
rename gate.u_mul.a_s1 gate_a_s1
rename gold.u_mul.b_s1 gold_b_s1
rename gate.u_mul.b_s1 gate_b_s1
rename gold.u_mul.shift_s1 gold_shift_s1
rename gate.u_mul.shift_s1 gate_shift_s1
rename gold.u_mul.low_s2 gold_low_s2
rename gate.u_mul.low_s2 gate_low_s2
rename gold.u_mul.high_s2 gold_high_s2
rename gate.u_mul.high_s2 gate_high_s2
rename gold.u_mul.shift_s2 gold_shift_s2
rename gate.u_mul.shift_s2 gate_shift_s2
rename gold.u_mul.product_s3 gold_product_s3
rename gate.u_mul.product_s3 gate_product_s3
rename gold.u_mul.shift_s3 gold_shift_s3
rename gate.u_mul.shift_s3 gate_shift_s3
rename gold.u_mul.mul_seq_term gold_result
rename gate.u_mul.mul_seq_term gate_result
rename gold.u_add.a_q gold_add_a
rename gate.u_add.a_q gate_add_a
rename gold.u_add.b_q gold_add_b
rename gate.u_add.b_q gate_add_b
rename gold_state seq_state
rename gold_batch seq_batch
rename gold_add_op seq_add_op
rename gold_mul_issue seq_issue
rename gold_mul_count seq_count
rename gold_mul_pending seq_pending
rename gold_u_mul.valid_s1 seq_valid_s1
rename gold_u_mul.valid_s2 seq_valid_s2
rename gold_u_mul.valid_s3 seq_valid_s3
rename gold_u_mul.mul_seq_valid seq_valid_result
rename gold_u_mul.tag_s1 seq_tag_s1
rename gold_u_mul.tag_s2 seq_tag_s2
rename gold_u_mul.tag_s3 seq_tag_s3
rename gold_u_mul.mul_seq_tag seq_tag_result
rename gold_residual_rate seq_residual_rate
rename gold_residual_span seq_residual_span
cd ..
expose -input miter/w:gold_low_s2 miter/w:gate_low_s2 miter/w:gold_high_s2 miter/w:gate_high_s2
expose miter/w:gold_* miter/w:gate_* %u miter/w:seq_* %u miter/i:* %d

# Common reset in the first cycle
read_verilog -sv -formal m31_top.sv
hierarchy -top csl_equiv_m31
proc
flatten
expose -input w:u_miter.in_* w:u_miter.in_clk w:u_miter.in_rst_n %u %d

[file m31_top.sv]
module csl_equiv_m31 (
    input clk,
    input rst_n
);

  localparam [4:0] CALC_IDLE = 5'd0;
  localparam [4:0] CALC_MUL = 5'd1;
  localparam [4:0] CALC_ADD = 5'd3;
  localparam [4:0] CALC_H2 = 5'd9;
  localparam [4:0] CALC_RESIDUAL_PHASE = 5'd19;
  localparam [4:0] CALC_CYCLE_DELTA = 5'd20;
  localparam [4:0] CALC_FINISH = 5'd21;
  localparam [4:0] CALC_DONE = 5'd22;
  localparam [4:0] SUM_RATE_SPAN = 5'd18;
  localparam [4:0] SUM_CYCLES = 5'd19;

  wire         trigger;
  wire [447:0] gold_term, gate_term;
  wire signed [16:0] gold_a_s1, gate_a_s1, gold_b_s1, gate_b_s1;
  wire [5:0] gold_shift_s1, gate_shift_s1, gold_shift_s2, gate_shift_s2;
  wire [5:0] gold_shift_s3, gate_shift_s3;
  (* anyseq *) wire signed [25:0] gold_low_s2, gate_low_s2, gold_high_s2, gate_high_s2;
  wire signed [33:0] gold_product_s3, gate_product_s3;
  wire [63:0] gold_result, gate_result;
  wire [63:0] gold_add_a, gate_add_a, gold_add_b, gate_add_b;
  wire [4:0] state, add_op;
  wire [2:0] batch, issue, count, tag_s1, tag_s2, tag_s3, tag_result;
  wire [3:0] pending;
  wire valid_s1, valid_s2, valid_s3, valid_result;
  wire [31:0] residual_rate, residual_span;
  reg started = 1'b0;

  miter u_miter (
      .in_clk         (clk),
      .in_rst_n       (rst_n),
      .trigger        (trigger),
      .gold_term      (gold_term),
      .gate_term      (gate_term),
      .gold_a_s1      (gold_a_s1),
      .gate_a_s1      (gate_a_s1),
      .gold_b_s1      (gold_b_s1),
      .gate_b_s1      (gate_b_s1),
      .gold_shift_s1  (gold_shift_s1),
      .gate_shift_s1  (gate_shift_s1),
      .gold_low_s2    (gold_low_s2),
      .gate_low_s2    (gate_low_s2),
      .gold_high_s2   (gold_high_s2),
      .gate_high_s2   (gate_high_s2),
      .gold_shift_s2  (gold_shift_s2),
      .gate_shift_s2  (gate_shift_s2),
      .gold_product_s3(gold_product_s3),
      .gate_product_s3(gate_product_s3),
      .gold_shift_s3  (gold_shift_s3),
      .gate_shift_s3  (gate_shift_s3),
      .gold_result    (gold_result),
      .gate_result    (gate_result),
      .gold_add_a     (gold_add_a),
      .gate_add_a     (gate_add_a),
      .gold_add_b     (gold_add_b),
      .gate_add_b     (gate_add_b),
      .seq_state      (state),
      .seq_batch      (batch),
      .seq_add_op     (add_op),
      .seq_issue      (issue),
      .seq_count      (count),
      .seq_pending    (pending),
      .seq_valid_s1   (valid_s1),
      .seq_valid_s2   (valid_s2),
      .seq_valid_s3   (valid_s3),
      .seq_valid_result(valid_result),
      .seq_tag_s1     (tag_s1),
      .seq_tag_s2     (tag_s2),
      .seq_tag_s3     (tag_s3),
      .seq_tag_result (tag_result),
      .seq_residual_rate(residual_rate),
      .seq_residual_span(residual_span)
  );

  always @(posedge clk) started <= 1'b1;

  // Span batch and the states that follow it
  // Batch codes above BATCH_SPAN take the same branches as BATCH_SPAN in the
  // RTL, so we treat them alike.
  wire span = batch > 3'd3;
  wire dead = state == CALC_IDLE || (state >= 5'd4 && state <= CALC_H2) ||
              state == CALC_FINISH || state == CALC_DONE;
  wire after_span = state == CALC_RESIDUAL_PHASE || state == CALC_CYCLE_DELTA ||
                    (state == CALC_ADD && (add_op == SUM_RATE_SPAN || add_op == SUM_CYCLES));

  // Span operands by tag
  // The original issues the low half of the span with tag 0 and the mutant
  // issues the high half first.
  wire signed [16:0] rate = residual_rate[16:0];
  wire signed [16:0] span_low = {1'b0, residual_span[15:0]};
  wire signed [16:0] span_high = $signed(residual_span[31:16]);

  // Partial products, cut
  // The second multiplier stage is a free value in both copies. Two products
  // are assumed equal when their operands were equal, in the same cycle or one
  // cycle apart, which holds for the real multiplier and is all the swapped
  // order needs. This keeps the multiplier arrays out of the solver.
  reg signed [16:0] gold_a_d1, gold_b_d1, gate_a_d1, gate_b_d1;
  reg signed [16:0] gold_a_d2, gold_b_d2, gate_a_d2, gate_b_d2;
  reg signed [25:0] gold_low_d1, gold_high_d1, gate_low_d1, gate_high_d1;
  reg valid_s2_d1 = 1'b0;

  always @(posedge clk) begin
    gold_a_d1 <= gold_a_s1;
    gold_b_d1 <= gold_b_s1;
    gate_a_d1 <= gate_a_s1;
    gate_b_d1 <= gate_b_s1;
    gold_a_d2 <= gold_a_d1;
    gold_b_d2 <= gold_b_d1;
    gate_a_d2 <= gate_a_d1;
    gate_b_d2 <= gate_b_d1;
    gold_low_d1 <= gold_low_s2;
    gold_high_d1 <= gold_high_s2;
    gate_low_d1 <= gate_low_s2;
    gate_high_d1 <= gate_high_s2;
    valid_s2_d1 <= valid_s2;
  end

  always @* begin
    if (started && valid_s2) begin
      if (gold_a_d1 == gate_a_d1 && gold_b_d1 == gate_b_d1)
        assume (gold_low_s2 == gate_low_s2 && gold_high_s2 == gate_high_s2);
      if (valid_s2_d1 && gold_a_d1 == gate_a_d2 && gold_b_d1 == gate_b_d2)
        assume (gold_low_s2 == gate_low_d1 && gold_high_s2 == gate_high_d1);
      if (valid_s2_d1 && gate_a_d1 == gold_a_d2 && gate_b_d1 == gold_b_d2)
        assume (gate_low_s2 == gold_low_d1 && gate_high_s2 == gold_high_d1);
    end
  end

  wire landed0 = issue > 3'd0 && !(valid_s1 && tag_s1 == 3'd0) && !(valid_s2 && tag_s2 == 3'd0) &&
                 !(valid_s3 && tag_s3 == 3'd0) && !(valid_result && tag_result == 3'd0);
  wire landed1 = issue > 3'd1 && !(valid_s1 && tag_s1 == 3'd1) && !(valid_s2 && tag_s2 == 3'd1) &&
                 !(valid_s3 && tag_s3 == 3'd1) && !(valid_result && tag_result == 3'd1);

  wire [63:0] gold_term0 = gold_term[63:0];
  wire [63:0] gold_term1 = gold_term[127:64];
  wire [63:0] gate_term0 = gate_term[63:0];
  wire [63:0] gate_term1 = gate_term[127:64];
  wire terms_equal = gold_term0 == gate_term0 && gold_term1 == gate_term1;
  wire terms_swapped = gold_term0 == gate_term1 && gold_term1 == gate_term0;

  always @* begin
    if (!started) assume (!rst_n);

    // Outputs and all other flops
    assert (!trigger);
    assert (gold_term[447:128] == gate_term[447:128]);

    // Multiplier bookkeeping
    assert (pending == valid_s1 + valid_s2 + valid_s3 + valid_result);
    if (valid_s1 || valid_s2 || valid_s3 || valid_result) assert (state == CALC_MUL);
    if (state == CALC_MUL) assert (count >= 3'd2 && issue <= count);
    if (state == CALC_MUL && span) assert (count == 3'd2);
    if (valid_s1) assert (tag_s1 < issue);
    if (valid_s2) assert (tag_s2 < issue);
    if (valid_s3) assert (tag_s3 < issue);
    if (valid_result) assert (tag_result < issue);

    // Where the span batch can be
    if (span) assert (state == CALC_MUL || dead || after_span);

    // Adder operands, equal or swapped
    assert ((gold_add_a == gate_add_a && gold_add_b == gate_add_b) ||
            (gold_add_a == gate_add_b && gold_add_b == gate_add_a));

    // Multiplier stages and terms of the other batches
    if (!span) begin
      if (valid_s1) assert (gold_a_s1 == gate_a_s1 && gold_b_s1 == gate_b_s1 &&
                            gold_shift_s1 == gate_shift_s1);
      if (valid_s2) assert (gold_low_s2 == gate_low_s2 && gold_high_s2 == gate_high_s2 &&
                            gold_shift_s2 == gate_shift_s2);
      if (valid_s3) assert (gold_product_s3 == gate_product_s3 &&
                            gold_shift_s3 == gate_shift_s3);
      if (valid_result) assert (gold_result == gate_result);
      if (state == CALC_MUL) begin
        if (landed0) assert (gold_term0 == gate_term0);
        if (landed1) assert (gold_term1 == gate_term1);
      end else if (!dead) begin
        assert (terms_equal);
      end
    end

    // Span batch, each copy against the half it issues for the tag
    if (span) begin
      if (valid_s1) assert (gold_a_s1 == rate && gate_a_s1 == rate &&
                            gold_b_s1 == (tag_s1 != 3'd0 ? span_high : span_low) &&
                            gate_b_s1 == (tag_s1 == 3'd0 ? span_high : span_low) &&
                            gold_shift_s1 == (tag_s1 != 3'd0 ? 6'd16 : 6'd0) &&
                            gate_shift_s1 == (tag_s1 == 3'd0 ? 6'd16 : 6'd0));
      if (state != CALC_MUL && !dead) assert (terms_swapped);
    end
  end

endmodule
