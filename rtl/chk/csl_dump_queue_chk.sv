// Assertions on the dump queue
module csl_dump_queue_chk
  import csl_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      integ_queue_push,
    // Only the marker flags of a pushed entry are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_dump_t integ_queue_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      push_accept,
    input logic      push_drop,
    input logic      track_host_queue_drop_valid,
    input logic      queue_push_ready,
    input logic      queue_host_valid,
    input csl_dump_t queue_host_dump,
    input logic      host_queue_ready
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

  // Only admitted entries reach the FIFO, and every drop is reported
  never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> queue_push_ready);

  drop_reported :
  assert property (@(posedge clk) disable iff (!rst_n) push_drop |=> track_host_queue_drop_valid);

  // The apply hold keeps room for every apply marker
  apply_marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_queue_push && integ_queue_dump.apply_marker |-> queue_push_ready);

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

bind csl_dump_queue csl_dump_queue_chk u_csl_dump_queue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .integ_queue_push(integ_queue_push),
    .integ_queue_dump(integ_queue_dump),
    .push_accept     (push_accept),
    .push_drop       (push_drop),
    .track_host_queue_drop_valid(track_host_queue_drop_valid),
    .queue_push_ready(queue_push_ready),
    .queue_host_valid(queue_host_valid),
    .queue_host_dump (queue_host_dump),
    .host_queue_ready(host_queue_ready)
);
