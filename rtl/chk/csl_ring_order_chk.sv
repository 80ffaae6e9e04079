// Record accounting and sequence number checks on the ring writer
module csl_ring_order_chk #(
    parameter int unsigned DEPTH = 96
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dump_arrive,
    input logic              dump_push_valid,
    input logic              dump_push_ready,
    input logic              dump_arrive_drop,
    input logic              dump_pop_valid,
    input logic              dump_pop_ready,
    input logic              dump_flush_drop,
    input logic              meas_take,
    input logic              meas_drop,
    input logic              track_host_meas_valid,
    input logic [ 1:0]       writer_ring_issue,
    input logic [31:0]       dump_push_seq,
    input logic [31:0]       dump_pop_seq,
    input logic [31:0]       dump_record_seq,
    input logic [31:0]       meas_record_seq,
    input logic [ 1:0][31:0] ring_regs_seq,
    input logic              dump_fresh_start,
    input logic              meas_fresh_start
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

  // Numbers taken since the ring last started afresh
  logic [31:0] dump_numbered;
  logic [31:0] meas_numbered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_numbered <= '0;
      meas_numbered <= '0;
    end else begin
      if (dump_fresh_start) dump_numbered <= '0;
      else if (dump_arrive) dump_numbered <= dump_numbered + 32'd1;
      if (meas_fresh_start) meas_numbered <= '0;
      else if (meas_take) meas_numbered <= meas_numbered + 32'd1;
    end
  end

  // Numbers of the queued dumps in queue order
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [DEPTH-1:0][31:0] queue_seq;
  logic [INDEX_W-1:0] queue_write;
  logic [INDEX_W-1:0] queue_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
    end else begin
      if (dump_push_valid && dump_push_ready) begin
        queue_seq[queue_write] <= dump_numbered;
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
      dump_arrive |-> dump_push_seq == dump_numbered);

  // A queued dump leaves with its own number, in queue order
  seq_dump_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_pop_valid && dump_pop_ready |-> dump_pop_seq == queue_seq[queue_read]);

  seq_dump_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_ring_issue[0] |-> dump_record_seq == queue_seq[queue_read]);

  seq_meas_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_ring_issue[1] |-> meas_record_seq == meas_numbered);

endmodule

bind csl_ring_writer csl_ring_order_chk #(
    .DEPTH(CSL_RECORD_FIFO_DEPTH)
) u_csl_ring_order_chk (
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
    .writer_ring_issue    (writer_ring_issue),
    .dump_push_seq        (dump_push_entry.seq),
    .dump_pop_seq         (dump_pop_entry.seq),
    .dump_record_seq      (ring_writer_record[0][63:32]),
    .meas_record_seq      (ring_writer_record[1][63:32]),
    .ring_regs_seq        (ring_regs_seq),
    .dump_fresh_start     (u_dump_ring.fresh_start),
    .meas_fresh_start     (u_meas_ring.fresh_start)
);
