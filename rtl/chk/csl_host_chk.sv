// Ring writer invariants
module csl_host_chk
  import csl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       track_host_meas_valid,
    input logic       host_track_meas_ready,
    input logic       meas_waiting,
    input logic       dump_pop_valid,
    input logic       dump_pop_ready,
    input logic [1:0] writer_ring_issue,
    input logic [1:0] ring_issue_allowed,
    input logic [1:0] ring_writer_valid,
    input logic [6:0] meas_resolved,
    input logic       host_front_meas_done,
    input logic       dump_flagged,
    input logic       track_host_shape_valid,
    input logic       host_track_shape_pop,
    input logic       pair_admit,
    input logic       shape_pending,
    input logic       started,
    input logic       host_loop_ready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // FIFO and measurement handshakes
  a_pop_needs_valid :
  assert property (dump_pop_ready |-> dump_pop_valid);
  a_meas_ready_needs_valid :
  assert property (host_track_meas_ready |-> track_host_meas_valid);
  a_meas_waiting_held :
  assert property (meas_waiting |-> track_host_meas_valid);

  // Issue only from a candidate of an open ring with space
  a_issue_candidate :
  assert property ((writer_ring_issue & ~ring_writer_valid) == 2'b00);
  a_issue_allowed :
  assert property ((writer_ring_issue & ~ring_issue_allowed) == 2'b00);

  // Measurement accounting stays within one strobe
  a_meas_count :
  assert property (meas_resolved < 7'(CSL_CHANNELS));
  a_meas_done_pulse :
  assert property (host_front_meas_done |=> !host_front_meas_done);

  // Shape FIFO pops only for a flagged dump, while its head is valid
  a_shape_pop_flagged :
  assert property (host_track_shape_pop |-> dump_flagged && track_host_shape_valid);
  a_shape_pop_each_flagged :
  assert property (dump_flagged && track_host_shape_valid |-> host_track_shape_pop);

  // The loop unit waits only in a pair's second cycle
  a_loop_wait_for_pair :
  assert property (started && !host_loop_ready |-> shape_pending);
  a_shape_after_pair :
  assert property (shape_pending == $past(pair_admit));

endmodule

bind csl_ring_writer csl_host_chk u_host_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .track_host_meas_valid (track_host_meas_valid),
    .host_track_meas_ready (host_track_meas_ready),
    .meas_waiting          (meas_waiting),
    .dump_pop_valid        (dump_pop_valid),
    .dump_pop_ready        (dump_pop_ready),
    .writer_ring_issue     (writer_ring_issue),
    .ring_issue_allowed    (ring_issue_allowed),
    .ring_writer_valid     (ring_writer_valid),
    .meas_resolved         (meas_resolved),
    .host_front_meas_done  (host_front_meas_done),
    .dump_flagged          (dump_flagged),
    .track_host_shape_valid(track_host_shape_valid),
    .host_track_shape_pop  (host_track_shape_pop),
    .pair_admit            (pair_admit),
    .shape_pending         (shape_pending),
    .started               (started),
    .host_loop_ready       (host_loop_ready)
);
