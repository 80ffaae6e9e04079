// Record accounting checks on the ring writer
module csl_ring_order_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dump_arrive,
    input logic       dump_push_valid,
    input logic       dump_push_ready,
    input logic       dump_arrive_drop,
    input logic       dump_pop_valid,
    input logic       dump_pop_ready,
    input logic       dump_flush_drop,
    input logic       meas_take,
    input logic       meas_drop,
    input logic       track_host_meas_valid,
    input logic [1:0] writer_ring_issue
);

  // Every dump that arrives is queued or dropped, never both
  dump_queued_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_arrive |-> (dump_push_valid && dump_push_ready) != dump_arrive_drop);

  dump_drop_only_on_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) dump_arrive_drop |-> dump_arrive);

  // Every queued dump leaves once, issued or flushed
  dump_pop_is_issue_or_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_pop_ready == (writer_ring_issue[0] || dump_flush_drop) &&
      !(writer_ring_issue[0] && dump_flush_drop));

  dump_issue_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) writer_ring_issue[0] |-> dump_pop_valid);

  // Every measurement is taken once, issued or dropped
  meas_issue_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_take |-> track_host_meas_valid && (writer_ring_issue[1] != meas_drop));

endmodule

bind csl_ring_writer csl_ring_order_chk u_csl_ring_order_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dump_arrive          (dump_arrive),
    .dump_push_valid      (dump_push_valid),
    .dump_push_ready      (dump_push_ready),
    .dump_arrive_drop     (dump_arrive_drop),
    .dump_pop_valid       (dump_pop_valid),
    .dump_pop_ready       (dump_pop_ready),
    .dump_flush_drop      (dump_flush_drop),
    .meas_take            (meas_take),
    .meas_drop            (meas_drop),
    .track_host_meas_valid(track_host_meas_valid),
    .writer_ring_issue    (writer_ring_issue)
);
