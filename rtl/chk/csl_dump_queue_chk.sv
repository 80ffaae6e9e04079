// Assertions on the dump queue
module csl_dump_queue_chk
  import csl_pkg::*;
#(
    parameter int unsigned DUMPS   = CSL_DUMP_QUEUE_DUMPS,
    parameter int unsigned MARKERS = CSL_DUMP_QUEUE_MARKERS
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              integ_queue_push,
    // Only the marker flags of a pushed entry are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_dump_t                         integ_queue_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              push_accept,
    input logic                              push_drop,
    input logic                              track_host_queue_drop_valid,
    input logic                              queue_push_ready,
    input logic                              queue_host_valid,
    input csl_dump_t                         queue_host_dump,
    input logic                              host_queue_ready,
    input logic      [  $clog2(DUMPS+1)-1:0] dump_count,
    input logic      [$clog2(MARKERS+3)-1:0] reserved,
    input logic                              life_queue_start,
    input logic                              queue_life_marker_full,
    input logic                              queue_life_apply_hold
);

  localparam int unsigned KEY_W = CSL_BLOCK_INDEX_W + CSL_CHANNEL_W;

  // Pop order key, block then channel
  logic             pop_fire;
  logic [KEY_W-1:0] pop_key;
  logic [KEY_W-1:0] last_pop_key;
  logic             popped_before;

  assign pop_fire = queue_host_valid && host_queue_ready;
  assign pop_key = {
    queue_host_dump.boundary[CSL_SAMPLE_COUNT_W-1:CSL_SAMPLE_INDEX_W], queue_host_dump.channel
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_before <= 1'b0;
      last_pop_key  <= '0;
    end else if (pop_fire) begin
      popped_before <= 1'b1;
      last_pop_key  <= pop_key;
    end
  end

  // Entries of each kind in the queue, counted from the ports
  logic push_marker;
  logic pop_marker;
  int   markers_queued;
  int   dumps_queued;

  assign push_marker = integ_queue_dump.start_marker || integ_queue_dump.apply_marker;
  assign pop_marker  = queue_host_dump.start_marker || queue_host_dump.apply_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      markers_queued <= 0;
      dumps_queued   <= 0;
    end else begin
      markers_queued <= markers_queued + int'(push_accept && push_marker) -
          int'(pop_fire && pop_marker);
      dumps_queued <= dumps_queued + int'(push_accept && !push_marker) -
          int'(pop_fire && !pop_marker);
    end
  end

  // Only admitted entries reach the FIFO, and every drop is reported
  never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> queue_push_ready);

  drop_reported :
  assert property (@(posedge clk) disable iff (!rst_n) push_drop |=> track_host_queue_drop_valid);

  // A marker always finds one of its own places
  marker_finds_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_queue_push && push_marker |-> push_accept && markers_queued < int'(MARKERS));

  // A dump is dropped exactly when DUMPS dumps wait at the start of the cycle
  dump_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_queue_push && !push_marker |-> push_accept == (dumps_queued < int'(DUMPS)));

  dump_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dump_count) == dumps_queued);

  // Reservations cover every queued marker and never pass the limit
  reservations_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved) <= int'(MARKERS) && int'(reserved) >= markers_queued);

  full_flag_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_life_marker_full == (int'(reserved) == int'(MARKERS)));

  apply_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n) queue_life_apply_hold ==
      (int'(reserved) == int'(MARKERS) ||
       (int'(reserved) == int'(MARKERS) - 1 && life_queue_start)));

  pops_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_fire && popped_before |-> pop_key > last_pop_key);

  head_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) queue_host_valid && !host_queue_ready
      |=> queue_host_valid && queue_host_dump == $past(
      queue_host_dump
  ));


  // Test plan cover points
  cov_queue_drop :
  cover property (@(posedge clk) disable iff (!rst_n) push_drop);

  cov_gap_dump :
  cover property (@(posedge clk) disable iff (!rst_n) pop_fire && queue_host_dump.gap);

endmodule

bind csl_dump_queue csl_dump_queue_chk #(
    .DUMPS  (DUMPS),
    .MARKERS(MARKERS)
) u_csl_dump_queue_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .integ_queue_push           (integ_queue_push),
    .integ_queue_dump           (integ_queue_dump),
    .push_accept                (push_accept),
    .push_drop                  (push_drop),
    .track_host_queue_drop_valid(track_host_queue_drop_valid),
    .queue_push_ready           (queue_push_ready),
    .queue_host_valid           (queue_host_valid),
    .queue_host_dump            (queue_host_dump),
    .host_queue_ready           (host_queue_ready),
    .dump_count                 (dump_count),
    .reserved                   (reserved),
    .life_queue_start           (life_queue_start),
    .queue_life_marker_full     (queue_life_marker_full),
    .queue_life_apply_hold      (queue_life_apply_hold)
);
