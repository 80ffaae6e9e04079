bind csl_ring_writer csl_ring_writer_fv u_ring_writer_fv (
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
