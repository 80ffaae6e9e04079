// Assertions on the shape FIFO beside the dump queue, against a copy of the
// channel and generation of every flagged dump that has left the queue
module csl_shape_fifo_chk
  import csl_pkg::*;
#(
    parameter int unsigned SHAPES = CSL_SHAPE_FIFO_DEPTH,
    parameter int unsigned NEED   = CSL_SHAPE_FIFO_NEED
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              push_accept,
    // Only the flags and tags of the entries are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_dump_t                         integ_queue_dump,
    input csl_shape_t                        integ_queue_shape,
    input csl_dump_t                         queue_host_dump,
    input csl_shape_t                        queue_host_shape,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              queue_host_valid,
    input logic                              host_queue_ready,
    input logic                              shape_push,
    input logic                              shape_push_ready,
    input logic                              queue_host_shape_valid,
    input logic                              host_queue_shape_pop,
    input logic       [$clog2(SHAPES+1)-1:0] shape_count
);

  localparam int unsigned TAG_W = CSL_CHANNEL_W + CSL_GENERATION_W;

  logic             push_flagged;
  logic             pop_flagged;
  logic             shape_pop;
  logic [TAG_W-1:0] push_tag;
  logic [TAG_W-1:0] pop_tag;
  logic [TAG_W-1:0] shape_head_tag;
  logic [TAG_W-1:0] shape_push_tag;

  assign push_flagged = push_accept && integ_queue_dump.shape &&
      !integ_queue_dump.start_marker && !integ_queue_dump.apply_marker;
  assign pop_flagged = queue_host_valid && host_queue_ready && queue_host_dump.shape &&
      !queue_host_dump.start_marker && !queue_host_dump.apply_marker;
  assign shape_pop = queue_host_shape_valid && host_queue_shape_pop;
  assign push_tag = {integ_queue_dump.channel, integ_queue_dump.generation};
  assign pop_tag = {queue_host_dump.channel, queue_host_dump.generation};
  assign shape_push_tag = {integ_queue_shape.channel, integ_queue_shape.generation};
  assign shape_head_tag = {queue_host_shape.channel, queue_host_shape.generation};

  // Flagged dumps in the dump queue, and the tags of those that have left it
  // and still wait for their shape entry
  int               flagged_queued;
  int               waiting;
  logic [TAG_W-1:0] waiting_tag    [SHAPES];
  int               waiting_head;
  int               waiting_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flagged_queued <= 0;
      waiting        <= 0;
      waiting_head   <= 0;
      waiting_tail   <= 0;
    end else begin
      flagged_queued <= flagged_queued + int'(push_flagged) - int'(pop_flagged);
      waiting <= waiting + int'(pop_flagged) - int'(shape_pop);
      if (pop_flagged) waiting_tail <= (waiting_tail + 1) % int'(SHAPES);
      if (shape_pop) waiting_head <= (waiting_head + 1) % int'(SHAPES);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_flagged) waiting_tag[waiting_tail] <= pop_tag;
  end

  // Pushed with the admitted dump and with its tags, never for a marker
  push_with_flagged_dump :
  assert property (@(posedge clk) disable iff (!rst_n) shape_push == push_flagged);

  push_tags_match :
  assert property (@(posedge clk) disable iff (!rst_n) shape_push |-> shape_push_tag == push_tag);

  push_boundary_matches :
  assert property (@(posedge clk) disable iff (!rst_n) shape_push |->
      integ_queue_shape.boundary_tag == integ_queue_dump.boundary[CSL_SHAPE_TAG_W-1:0]);

  never_pushed_full :
  assert property (@(posedge clk) disable iff (!rst_n) shape_push |-> shape_push_ready);

  within_need :
  assert property (@(posedge clk) disable iff (!rst_n) int'(shape_count) <= int'(NEED));

  // One entry for every flagged dump in the queue or past it
  count_matches_dumps :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(shape_count) == flagged_queued + waiting);

  pop_only_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_queue_shape_pop |-> queue_host_shape_valid);

  // A pop takes the entry of the oldest flagged dump that has left the queue
  pop_after_its_dump :
  assert property (@(posedge clk) disable iff (!rst_n) shape_pop |-> waiting > 0);

  pop_in_dump_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      shape_pop && (waiting > 0) |-> shape_head_tag == waiting_tag[waiting_head]);

  cov_shape_push :
  cover property (@(posedge clk) disable iff (!rst_n) shape_push);

endmodule

bind csl_dump_queue csl_shape_fifo_chk #(
    .SHAPES(SHAPES)
) u_csl_shape_fifo_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .push_accept           (push_accept),
    .integ_queue_dump      (integ_queue_dump),
    .integ_queue_shape     (integ_queue_shape),
    .queue_host_dump       (queue_host_dump),
    .queue_host_shape      (queue_host_shape),
    .queue_host_valid      (queue_host_valid),
    .host_queue_ready      (host_queue_ready),
    .shape_push            (shape_push),
    .shape_push_ready      (shape_push_ready),
    .queue_host_shape_valid(queue_host_shape_valid),
    .host_queue_shape_pop  (host_queue_shape_pop),
    .shape_count           (shape_count)
);
