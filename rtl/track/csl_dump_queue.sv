// Ordered queue of dumps and markers between the slots and the dump side.
// Dumps and markers have places of their own, counted apart. A dump that
// meets DUMPS dumps waiting is dropped and reported, and the channel's next
// dump that enters carries the gap flag. Markers are never dropped: their
// places are reserved at every accepted start and apply and freed when the
// dump side takes the marker, and the reservation count holds applies and
// refuses starts at its limit. The tap sums of an admitted dump with SHAPE
// enter a FIFO of their own in the same cycle, and only the record builder at
// the far end of the dump chain pops them.
module csl_dump_queue
  import csl_pkg::*;
#(
    parameter int unsigned DUMPS   = CSL_DUMP_QUEUE_DUMPS,
    parameter int unsigned MARKERS = CSL_DUMP_QUEUE_MARKERS,
    parameter int unsigned DEPTH   = DUMPS + MARKERS,
    parameter int unsigned SHAPES  = CSL_SHAPE_FIFO_DEPTH
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            integ_queue_push,
    input  csl_dump_t       integ_queue_dump,
    input  csl_shape_t      integ_queue_shape,
    output logic            queue_host_valid,
    output csl_dump_t       queue_host_dump,
    input  logic            host_queue_ready,
    output logic            queue_host_shape_valid,
    output csl_shape_t      queue_host_shape,
    input  logic            host_queue_shape_pop,
    input  logic            life_queue_start,
    input  logic            life_queue_apply,
    input  logic            life_queue_abort_armed,
    output logic            queue_life_marker_full,
    output logic            queue_life_apply_hold,
    output logic            track_host_queue_drop_valid,
    output csl_queue_drop_t track_host_queue_drop
);

  localparam int unsigned DUMP_COUNT_W = $clog2(DUMPS + 1);
  localparam int unsigned RESERVED_W = $clog2(MARKERS + 3);
  localparam int unsigned SHAPE_COUNT_W = $clog2(SHAPES + 1);

  // The places are counted apart, so the FIFO's push_ready is read only by
  // the checker and its fill and full flag are left open. The shape FIFO's
  // push_ready and count likewise feed only its checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          queue_push_ready;
  logic                          shape_push_ready;
  logic      [SHAPE_COUNT_W-1:0] shape_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          shape_push;
  logic                          push_marker;
  logic                          push_room;
  logic                          push_accept;
  logic                          push_drop;
  logic                          pop_fire;
  logic                          pop_marker;
  logic      [ DUMP_COUNT_W-1:0] dump_count;
  logic      [   RESERVED_W-1:0] reserved;
  logic      [   RESERVED_W-1:0] reserved_next;
  logic                          reserved_full;
  logic                          reserved_nearly;
  logic      [ CSL_CHANNELS-1:0] gap;
  csl_dump_t                     push_entry;

  // Admission by the dumps waiting at the start of the cycle
  assign push_marker = integ_queue_dump.start_marker || integ_queue_dump.apply_marker;
  assign push_room = push_marker || (dump_count < DUMP_COUNT_W'(DUMPS));
  assign push_accept = integ_queue_push && push_room;
  assign push_drop = integ_queue_push && !push_room;
  assign shape_push = push_accept && !push_marker && integ_queue_dump.shape;

  assign pop_fire = queue_host_valid && host_queue_ready;
  assign pop_marker = queue_host_dump.start_marker || queue_host_dump.apply_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_count <= '0;
    end else begin
      dump_count <= dump_count + DUMP_COUNT_W'(push_accept && !push_marker) -
          DUMP_COUNT_W'(pop_fire && !pop_marker);
    end
  end

  // Marker reservations
  assign reserved_next = reserved + RESERVED_W'(life_queue_start) + RESERVED_W'(life_queue_apply) -
      RESERVED_W'(pop_fire && pop_marker) - RESERVED_W'(life_queue_abort_armed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved        <= '0;
      reserved_full   <= 1'b0;
      reserved_nearly <= 1'b0;
    end else begin
      reserved        <= reserved_next;
      reserved_full   <= reserved_next >= RESERVED_W'(MARKERS);
      reserved_nearly <= reserved_next == RESERVED_W'(MARKERS - 1);
    end
  end

  // An apply and a start in one cycle take two places, so at one below the
  // limit the start goes first
  assign queue_life_marker_full = reserved_full;
  assign queue_life_apply_hold  = reserved_full || (reserved_nearly && life_queue_start);

  // Gap flags
  always_comb begin
    push_entry = integ_queue_dump;
    push_entry.gap = 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (integ_queue_dump.channel == CSL_CHANNEL_W'(channel)) begin
        push_entry.gap = !push_marker && gap[channel];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (integ_queue_push && (integ_queue_dump.channel == CSL_CHANNEL_W'(channel))) begin
          if (push_drop) begin
            gap[channel] <= 1'b1;
          end else if (!push_marker) begin
            gap[channel] <= 1'b0;
          end
        end
      end
    end
  end

  // Drop events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_host_queue_drop_valid <= 1'b0;
    end else begin
      track_host_queue_drop_valid <= push_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (push_drop) track_host_queue_drop.channel <= integ_queue_dump.channel;
  end

  csl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(csl_dump_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_accept),
      .push_ready(queue_push_ready),
      .push_data (push_entry),
      .pop_valid (queue_host_valid),
      .pop_ready (host_queue_ready),
      .pop_data  (queue_host_dump),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     (),
      .full      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Tap sums
  csl_fifo #(
      .DEPTH(SHAPES),
      .WIDTH($bits(csl_shape_t))
  ) u_shape_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(shape_push),
      .push_ready(shape_push_ready),
      .push_data (integ_queue_shape),
      .pop_valid (queue_host_shape_valid),
      .pop_ready (host_queue_shape_pop),
      .pop_data  (queue_host_shape),
      .count     (shape_count),
      /* verilator lint_off PINCONNECTEMPTY */
      .full      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
