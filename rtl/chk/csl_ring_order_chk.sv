// Record accounting, sequence number, pair and time-out checks on the ring writer
module csl_ring_order_chk #(
    parameter int unsigned DEPTH = 192
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dump_arrive,
    input logic              dump_flagged,
    input logic              single_admit,
    input logic              single_drop,
    input logic              pair_admit,
    input logic              pair_drop,
    input logic              shape_pending,
    input logic              dump_push_valid,
    input logic              dump_push_ready,
    input logic              dump_push_shape,
    input logic              dump_pop_valid,
    input logic              dump_pop_ready,
    input logic              dump_pop_shape,
    input logic              dump_pop_pair,
    input logic              dump_flush_drop,
    input logic              meas_take,
    input logic              meas_drop,
    input logic              track_host_meas_valid,
    input logic [ 1:0]       writer_ring_issue,
    input logic              dump_ring_response,
    input logic              writer_ring_response_okay,
    input logic              dump_ring_error,
    input logic [16:0]       dump_wr_ptr,
    input logic [16:0]       dump_ptr_mask,
    input logic [31:0]       dump_push_seq,
    input logic [31:0]       dump_pop_seq,
    input logic [31:0]       dump_record_seq,
    input logic [31:0]       meas_record_seq,
    input logic [ 1:0][31:0] ring_regs_seq,
    input logic              dump_fresh_start,
    input logic              dump_quiesce_end,
    input logic              meas_fresh_start,
    input logic              dump_block_pulse,
    input logic              dump_wr_moved,
    input logic              dump_rd_moved,
    input logic [16:0]       dump_unread,
    input logic [23:0]       dump_timeout,
    input logic              dump_irq_timeout
);

  // Every dump that arrives is queued or dropped, never both
  dump_queued_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) dump_arrive |-> $onehot(
      {single_admit, single_drop, pair_admit, pair_drop}
  ));

  dump_admit_pushes :
  assert property (@(posedge clk) disable iff (!rst_n)
      single_admit || pair_admit |-> dump_push_valid && dump_push_ready && !dump_push_shape);

  dump_drop_only_on_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      single_drop || pair_drop || single_admit || pair_admit |-> dump_arrive);

  pair_flag_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_arrive |-> dump_flagged == (pair_admit || pair_drop));

  // A pair's shape record enters in the next cycle, right behind its dump
  shape_follows_dump_in_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_admit |=> shape_pending && dump_push_valid && dump_push_ready && dump_push_shape &&
      !dump_arrive);

  shape_push_only_for_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_push_valid && dump_push_shape |-> shape_pending);

  // Every queued record leaves once, issued or flushed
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

  // Numbers taken since the ring last started afresh, two for a pair
  logic [31:0] dump_numbered;
  logic [31:0] meas_numbered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_numbered <= '0;
      meas_numbered <= '0;
    end else begin
      if (dump_fresh_start) dump_numbered <= '0;
      else if (dump_arrive) dump_numbered <= dump_numbered + (dump_flagged ? 32'd2 : 32'd1);
      if (meas_fresh_start) meas_numbered <= '0;
      else if (meas_take) meas_numbered <= meas_numbered + 32'd1;
    end
  end

  // Numbers of the queued records in queue order
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [DEPTH-1:0][31:0] queue_seq;
  logic [INDEX_W-1:0] queue_write;
  logic [INDEX_W-1:0] queue_read;
  logic [31:0] push_expected;
  logic [31:0] shape_expected;

  assign push_expected = dump_push_shape ? shape_expected : dump_numbered;

  always_ff @(posedge clk) begin
    if (pair_admit) shape_expected <= dump_numbered + 32'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
    end else begin
      if (dump_push_valid && dump_push_ready) begin
        queue_seq[queue_write] <= push_expected;
        queue_write <= queue_write == INDEX_W'(DEPTH - 1) ? '0 : queue_write + INDEX_W'(1);
      end
      if (dump_pop_valid && dump_pop_ready) begin
        queue_read <= queue_read == INDEX_W'(DEPTH - 1) ? '0 : queue_read + INDEX_W'(1);
      end
    end
  end

  // Every record takes the next number, queued or dropped
  seq_dump_register :
  assert property (@(posedge clk) disable iff (!rst_n) ring_regs_seq[0] == dump_numbered);

  seq_meas_register :
  assert property (@(posedge clk) disable iff (!rst_n) ring_regs_seq[1] == meas_numbered);

  seq_dump_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_push_valid && dump_push_ready |-> dump_push_seq == push_expected);

  // A queued record leaves with its own number, in queue order
  seq_dump_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_pop_valid && dump_pop_ready |-> dump_pop_seq == queue_seq[queue_read]);

  seq_dump_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_ring_issue[0] |-> dump_record_seq == queue_seq[queue_read]);

  seq_meas_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_ring_issue[1] |-> meas_record_seq == meas_numbered);

  // Pairs leave the FIFO together, issued or flushed, the shape right after
  // its dump with the next number
  logic        left_pair;
  logic [31:0] left_seq;
  logic        issued_pair;
  logic [31:0] issued_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_pair   <= 1'b0;
      left_seq    <= '0;
      issued_pair <= 1'b0;
      issued_seq  <= '0;
    end else begin
      if (dump_pop_valid && dump_pop_ready) begin
        left_pair <= dump_pop_pair;
        left_seq  <= dump_pop_seq;
      end
      if (writer_ring_issue[0]) begin
        issued_pair <= dump_pop_pair;
        issued_seq  <= dump_pop_seq;
      end
    end
  end

  shape_leaves_after_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_pop_valid && dump_pop_ready |->
      dump_pop_shape == left_pair && (!dump_pop_shape || dump_pop_seq == left_seq + 32'd1));

  shape_issued_after_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_ring_issue[0] && dump_pop_shape |-> issued_pair &&
      dump_pop_seq == issued_seq + 32'd1);

  // WR_PTR never stops between the two records of a pair. Each dump ring
  // burst keeps whether it carried a pair's dump until its response, and a
  // move by 2 must follow the OKAY of a pair's shape.
  localparam int unsigned BURSTS = 8;

  logic [BURSTS-1:0] burst_pair;
  logic [       2:0] burst_head;
  logic [       2:0] burst_tail;
  logic              response_pair;
  logic              after_pair_okay;
  logic              move_expected;
  logic              move_by_two;
  logic              pointer_reset;
  logic [      16:0] wr_ptr_last;
  logic [      16:0] wr_step;

  assign response_pair = burst_pair[burst_head];
  assign wr_step = (dump_wr_ptr - wr_ptr_last) & dump_ptr_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head <= '0;
      burst_tail <= '0;
      after_pair_okay <= 1'b0;
      move_expected <= 1'b0;
      move_by_two <= 1'b0;
      pointer_reset <= 1'b0;
      wr_ptr_last <= '0;
    end else begin
      if (writer_ring_issue[0]) burst_tail <= burst_tail + 3'd1;
      if (dump_ring_response) begin
        burst_head <= burst_head + 3'd1;
        after_pair_okay <= response_pair && writer_ring_response_okay && !dump_ring_error;
      end
      if (dump_fresh_start || dump_quiesce_end) after_pair_okay <= 1'b0;
      move_expected <= dump_ring_response && writer_ring_response_okay && !dump_ring_error &&
          !response_pair;
      move_by_two <= after_pair_okay;
      pointer_reset <= dump_fresh_start || dump_quiesce_end;
      wr_ptr_last <= dump_wr_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_ring_issue[0]) burst_pair[burst_tail] <= dump_pop_pair;
  end

  wr_ptr_moves_on_whole_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pointer_reset |-> (wr_step != '0) == move_expected);

  wr_ptr_steps_over_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pointer_reset && move_expected |-> wr_step == (move_by_two ? 17'd2 : 17'd1));

  // Dump ring time-out, against an idle run count that never saturates
  logic        run_end;
  logic        idle_sweep;
  logic [31:0] run_sweeps;
  logic        run_timed_out;
  logic [31:0] timeout_sweeps;

  assign run_end = dump_wr_moved || dump_rd_moved || dump_unread == '0;
  assign idle_sweep = dump_block_pulse && !run_end;
  assign timeout_sweeps = 32'(dump_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_sweeps <= '0;
      run_timed_out <= 1'b0;
    end else if (run_end) begin
      run_sweeps <= '0;
      run_timed_out <= 1'b0;
    end else begin
      if (idle_sweep) run_sweeps <= run_sweeps + 32'd1;
      if (dump_irq_timeout) run_timed_out <= 1'b1;
    end
  end

  timeout_on_idle_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_irq_timeout |-> idle_sweep && timeout_sweeps != '0 &&
      run_sweeps + 32'd1 >= timeout_sweeps);

  timeout_when_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_sweep && timeout_sweeps != '0 && run_sweeps + 32'd1 == timeout_sweeps |->
      dump_irq_timeout);

  // TIMEOUT written at or below the sweeps already counted
  timeout_when_overdue :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_sweep && timeout_sweeps != '0 && run_sweeps >= timeout_sweeps && !run_timed_out |->
      dump_irq_timeout);

  timeout_once_when_overdue :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_irq_timeout && run_timed_out |-> run_sweeps + 32'd1 == timeout_sweeps);

endmodule

bind csl_ring_writer csl_ring_order_chk #(
    .DEPTH(CSL_RECORD_FIFO_DEPTH)
) u_csl_ring_order_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .dump_arrive              (dump_arrive),
    .dump_flagged             (dump_flagged),
    .single_admit             (single_admit),
    .single_drop              (single_drop),
    .pair_admit               (pair_admit),
    .pair_drop                (pair_drop),
    .shape_pending            (shape_pending),
    .dump_push_valid          (dump_push_valid),
    .dump_push_ready          (dump_push_ready),
    .dump_push_shape          (fifo_push_entry.shape_record),
    .dump_pop_valid           (dump_pop_valid),
    .dump_pop_ready           (dump_pop_ready),
    .dump_pop_shape           (dump_pop_entry.shape_record),
    .dump_pop_pair            (!dump_pop_entry.shape_record && head_dump.shape),
    .dump_flush_drop          (dump_flush_drop),
    .meas_take                (meas_take),
    .meas_drop                (meas_drop),
    .track_host_meas_valid    (track_host_meas_valid),
    .writer_ring_issue        (writer_ring_issue),
    .dump_ring_response       (writer_ring_response[0]),
    .writer_ring_response_okay(writer_ring_response_okay),
    .dump_ring_error          (u_dump_ring.error),
    .dump_wr_ptr              (ring_regs_wr_ptr[0]),
    .dump_ptr_mask            (u_dump_ring.ptr_mask),
    .dump_push_seq            (fifo_push_entry.seq),
    .dump_pop_seq             (dump_pop_entry.seq),
    .dump_record_seq          (ring_writer_record[0][63:32]),
    .meas_record_seq          (ring_writer_record[1][63:32]),
    .ring_regs_seq            (ring_regs_seq),
    .dump_fresh_start         (u_dump_ring.fresh_start),
    .dump_quiesce_end         (u_dump_ring.quiesce_end),
    .meas_fresh_start         (u_meas_ring.fresh_start),
    .dump_block_pulse         (front_host_block_pulse),
    .dump_wr_moved            (u_dump_ring.wr_moved),
    .dump_rd_moved            (u_dump_ring.rd_moved),
    .dump_unread              (u_dump_ring.unread),
    .dump_timeout             (regs_ring_timeout),
    .dump_irq_timeout         (ring_irq_timeout[0])
);
