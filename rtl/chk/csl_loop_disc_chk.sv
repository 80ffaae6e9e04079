// Assertions on the discriminator datapath
module csl_loop_disc_chk
  import csl_loop_disc_pkg::*;
#(
    parameter int unsigned TAG_W = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     core_disc_valid,
    input logic                     disc_core_ready,
    input csl_disc_in_t             core_disc_in,
    input logic         [TAG_W-1:0] core_disc_tag,
    input logic                     disc_core_valid,
    input logic                     emit,
    input logic                     pending_head_valid,
    input logic                     nb_valid_p3,
    input logic                     dll_valid_l4,
    input logic         [      2:0] pending_count
);

  localparam int unsigned LATENCY = 49;
  localparam int unsigned MAX_IN_FLIGHT = 2;

  logic accept;
  logic [2:0] in_flight;

  assign accept = core_disc_valid && disc_core_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (accept != disc_core_valid) begin
      in_flight <= accept ? in_flight + 1'b1 : in_flight - 1'b1;
    end
  end

  // Request side
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disc_valid && !disc_core_ready |=> core_disc_valid
      && core_disc_in == $past(
      core_disc_in
  ) && core_disc_tag == $past(
      core_disc_tag
  ));

  // Request and response counts
  no_result_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) disc_core_valid |-> in_flight != '0);

  in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 3'(MAX_IN_FLIGHT));

  result_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##LATENCY disc_core_valid);

  // The deep $past is a checker-only cost
  /* verilator lint_off TICKCOUNT */
  result_only_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##LATENCY disc_core_valid |-> $past(
      accept, LATENCY
  ));
  /* verilator lint_on TICKCOUNT */

  // Internal sequencing
  emit_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> pending_head_valid);

  // The queue drops an entry one cycle before the result leaves
  pending_matches_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_count == in_flight - 3'(disc_core_valid));

  divider_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(nb_valid_p3 && dll_valid_l4));


  // Test plan cover points
  logic prompt_zero;

  assign prompt_zero = core_disc_in.carr_data ?
      core_disc_in.sums[csl_pkg::CSL_CORR_DATA] == '0 :
      core_disc_in.sums[csl_pkg::CSL_CORR_PROMPT] == '0;

  cov_nbdpd_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && core_disc_in.carr_disc == CSL_DISC_NBDPD && prompt_zero);

endmodule

bind csl_loop_disc csl_loop_disc_chk #(
    .TAG_W(TAG_W)
) u_csl_loop_disc_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .core_disc_valid   (core_disc_valid),
    .disc_core_ready   (disc_core_ready),
    .core_disc_in      (core_disc_in),
    .core_disc_tag     (core_disc_tag),
    .disc_core_valid   (disc_core_valid),
    .emit              (emit),
    .pending_head_valid(pending_head_valid),
    .nb_valid_p3       (nb_valid_p3),
    .dll_valid_l4      (dll_valid_l4),
    .pending_count     (pending_count)
);
