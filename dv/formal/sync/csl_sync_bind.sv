bind csl_sync csl_sync_fv u_sync_fv (
    .clk             (clk),
    .rst_n           (rst_n),
    .track_sync_valid(track_sync_valid),
    .sync_track_ready(sync_track_ready),
    .sync_loop_valid (sync_loop_valid),
    .loop_sync_ready (loop_sync_ready),
    .take_s0         (take_s0),
    .valid_stage     (valid_stage),
    .buffer_count    (buffer_count),
    .info_count      (info_count),
    .dump_push_ready (dump_push_ready),
    .info_push_ready (info_push_ready),
    .dump_pop_valid  (dump_pop_valid)
);
