// Assertions on one notch filter's product sequence
module csl_ic_notch_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       front_notch_valid,
    input logic [2:0] front_notch_pole,
    input logic [3:0] phase
);

  // The filter takes w >>> POLE from a register loaded in the cycle before
  // the sample, so neither may change in that cycle
  pole_settled :
  assert property (@(posedge clk) disable iff (!rst_n) front_notch_valid |-> $stable(
      front_notch_pole
  ));

  prediction_settled :
  assert property (@(posedge clk) disable iff (!rst_n) front_notch_valid |-> $past(
      phase
  ) == '0);

  // A sample never arrives while the products of the last one are formed
  no_sample_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) front_notch_valid |-> phase == '0);

  sequence_runs_through :
  assert property (@(posedge clk) disable iff (!rst_n) phase != '0 && phase != 4'd8 |=> phase == $past(
      phase
  ) + 4'd1);

  sequence_ends :
  assert property (@(posedge clk) disable iff (!rst_n) phase == 4'd8 |=> phase == '0);

endmodule

bind csl_ic_notch csl_ic_notch_chk u_notch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .front_notch_valid(front_notch_valid),
    .front_notch_pole (front_notch_pole),
    .phase            (phase)
);
