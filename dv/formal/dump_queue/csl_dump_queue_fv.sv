// Marker places of csl_dump_queue at reduced size: every marker finds a
// place and the reservations stay at or below MARKERS. The slots around the
// queue are cut to what the count sees: starts refused at the limit, armed
// channels that send their start marker or are aborted, applies held by the
// queue, and markers that reach the queue LATENCY cycles after their slot.
module csl_dump_queue_fv
  import csl_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      start_request,
    input logic      apply_request,
    input logic      arm_request,
    input logic      abort_request,
    input logic      dump_request,
    input logic      host_queue_ready,
    input csl_dump_t dump_fields
);

  localparam int unsigned DUMPS = 2;
  localparam int unsigned MARKERS = 2;
  localparam int unsigned DEPTH = DUMPS + MARKERS;
  localparam int unsigned LATENCY = 3;

  logic            integ_queue_push;
  csl_dump_t       integ_queue_dump;
  logic            queue_host_valid;
  csl_dump_t       queue_host_dump;
  logic            life_queue_start;
  logic            life_queue_apply;
  logic            life_queue_abort_armed;
  logic            queue_life_marker_full;
  logic            queue_life_apply_hold;
  logic            drop_valid;
  csl_queue_drop_t drop;

  // No dump here carries tap sums, so the shape FIFO stays empty
  /* verilator lint_off UNUSEDSIGNAL */
  logic            shape_valid;
  csl_shape_t      shape;
  /* verilator lint_on UNUSEDSIGNAL */

  csl_dump_queue #(
      .DUMPS  (DUMPS),
      .MARKERS(MARKERS),
      .DEPTH  (DEPTH),
      .SHAPES (2)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .integ_queue_push           (integ_queue_push),
      .integ_queue_dump           (integ_queue_dump),
      .integ_queue_shape          ('0),
      .queue_host_valid           (queue_host_valid),
      .queue_host_dump            (queue_host_dump),
      .host_queue_ready           (host_queue_ready),
      .queue_host_shape_valid     (shape_valid),
      .queue_host_shape           (shape),
      .host_queue_shape_pop       (1'b0),
      .life_queue_start           (life_queue_start),
      .life_queue_apply           (life_queue_apply),
      .life_queue_abort_armed     (life_queue_abort_armed),
      .queue_life_marker_full     (queue_life_marker_full),
      .queue_life_apply_hold      (queue_life_apply_hold),
      .track_host_queue_drop_valid(drop_valid),
      .track_host_queue_drop      (drop)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Slots: one slot read a cycle applies a commit, arms a channel or stops
  // an armed one, and a start is refused while every place is reserved
  int                 armed;
  logic               arm;
  logic [LATENCY-1:0] flight;
  logic               marker_out;

  assign life_queue_start = start_request && !queue_life_marker_full;
  assign life_queue_apply = apply_request && !queue_life_apply_hold;
  assign arm = arm_request && !apply_request && (armed > 0);
  assign life_queue_abort_armed = abort_request && !apply_request && !arm_request && (armed > 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed  <= 0;
      flight <= '0;
    end else begin
      armed  <= armed + int'(life_queue_start) - int'(arm) - int'(life_queue_abort_armed);
      flight <= {flight[LATENCY-2:0], life_queue_apply || arm};
    end
  end

  // A slot pushes at most one entry, a marker or a dump
  assign marker_out = flight[LATENCY-1];
  assign integ_queue_push = marker_out || dump_request;

  always_comb begin
    integ_queue_dump = dump_fields;
    integ_queue_dump.start_marker = 1'b0;
    integ_queue_dump.apply_marker = marker_out;
    integ_queue_dump.shape = 1'b0;
  end

  // Markers held in the FIFO, counted from its storage
  logic pop_fire;
  int   markers_queued;
  int   markers_stored;
  int   in_flight;

  assign pop_fire = queue_host_valid && host_queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      markers_queued <= 0;
    end else begin
      markers_queued <= markers_queued + int'(integ_queue_push && marker_out) -
          int'(pop_fire && (queue_host_dump.start_marker || queue_host_dump.apply_marker));
    end
  end

  function automatic logic is_marker(csl_dump_t entry);
    return entry.start_marker || entry.apply_marker;
  endfunction

  always_comb begin
    markers_stored = 0;
    for (int slot = 0; slot < 2; slot++) begin
      if (slot < int'(u_dut.u_fifo.head_count)) begin
        markers_stored += int'(is_marker(u_dut.u_fifo.head_data[slot]));
      end
    end
    if (u_dut.u_fifo.read_pending) markers_stored += int'(is_marker(u_dut.u_fifo.ram_rdata));
    for (int offset = 0; offset < DEPTH; offset++) begin
      if (offset < int'(u_dut.u_fifo.ram_count)) begin
        markers_stored += int'(is_marker(u_dut.u_fifo.u_storage.u_rf.g_flops.mem[
                                         (int'(u_dut.u_fifo.read_addr)+offset)%DEPTH]));
      end
    end
    in_flight = 0;
    for (int stage = 0; stage < LATENCY; stage++) in_flight += int'(flight[stage]);
  end

  always_comb begin
    if (rst_n) begin
      // No marker meets a full queue or a full marker part
      a_marker_place :
      assert (!(integ_queue_push && marker_out) ||
              (u_dut.queue_push_ready && markers_queued < int'(MARKERS)));
      a_reserved_bound : assert (int'(u_dut.reserved) <= int'(MARKERS));
      a_no_overflow : assert (!u_dut.push_accept || u_dut.queue_push_ready);

      // Induction helpers: the count is every marker queued, in flight and armed
      assert (int'(u_dut.reserved) == markers_queued + in_flight + armed);
      assert (markers_stored == markers_queued);
      assert (int'(u_dut.u_fifo.count) == markers_queued + int'(u_dut.dump_count));
      assert (int'(u_dut.dump_count) <= int'(DUMPS));
      assert (armed >= 0 && markers_queued >= 0);
      assert (u_dut.reserved_full == (int'(u_dut.reserved) >= int'(MARKERS)));
      assert (u_dut.reserved_nearly == (int'(u_dut.reserved) == int'(MARKERS) - 1));
    end
  end

endmodule
