bind csl_loop csl_loop_fv u_loop_fv (
    .clk            (clk),
    .rst_n          (rst_n),
    .sync_loop_valid(sync_loop_valid),
    .sync_loop_dump (sync_loop_dump),
    .sync_loop_info (sync_loop_info),
    .loop_sync_ready(loop_sync_ready),
    .loop_host_valid(loop_host_valid),
    .loop_host_dump (loop_host_dump),
    .loop_host_res  (loop_host_res),
    .host_loop_ready(host_loop_ready),
    .state          (state),
    .dump_q         (dump_q),
    .sync_flags     (sync_flags),
    .out_of_reset   (out_of_reset)
);
