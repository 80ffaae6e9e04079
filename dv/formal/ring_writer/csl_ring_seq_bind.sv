bind csl_ring_writer csl_ring_seq_fv #(
    .DEPTH(CSL_RECORD_FIFO_DEPTH)
) u_ring_seq_fv (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dump_arrive          (dump_arrive),
    .dump_push_valid      (dump_push_valid),
    .dump_push_ready      (dump_push_ready),
    .dump_push_seq        (dump_push_entry.seq),
    .dump_pop_valid       (dump_pop_valid),
    .dump_pop_ready       (dump_pop_ready),
    .dump_pop_seq         (dump_pop_entry.seq),
    .meas_take            (meas_take),
    .track_host_meas_valid(track_host_meas_valid),
    .writer_ring_issue    (writer_ring_issue),
    .dump_record_seq      (ring_writer_record[0][63:32]),
    .meas_record_seq      (ring_writer_record[1][63:32]),
    .ring_regs_seq        (ring_regs_seq),
    .dump_fresh_start     (u_dump_ring.fresh_start),
    .meas_fresh_start     (u_meas_ring.fresh_start),
    .fifo_count           (dump_fifo_count),
    .fifo_head_count      (u_dump_fifo.head_count),
    .fifo_read_pending    (u_dump_fifo.read_pending),
    .fifo_read_addr       (u_dump_fifo.read_addr),
    .fifo_head_seq_0      (u_dump_fifo.head_data[0][DumpEntryW-1-:32]),
    .fifo_head_seq_1      (u_dump_fifo.head_data[1][DumpEntryW-1-:32]),
    .fifo_rdata_seq       (u_dump_fifo.ram_rdata[DumpEntryW-1-:32]),
    .fifo_mem_seq         (u_dump_fifo.u_storage.u_rf.mem)
);
