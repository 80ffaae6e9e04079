// Ordered queue of dumps and markers between the slots and the dump side.
// The slots cannot wait, so a dump that meets a queue holding
// CSL_DUMP_QUEUE_DUMPS entries or more is dropped and reported, and the rest
// of the queue is kept for markers. The channel's next dump that enters
// carries the gap flag. Applies are held back while the queue holds more than
// CSL_DUMP_QUEUE_APPLY_LIMIT entries, which leaves room for every marker
// already in the pipeline.
module csl_dump_queue
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic integ_queue_push,
    input csl_dump_t integ_queue_dump,
    output logic queue_host_valid,
    output csl_dump_t queue_host_dump,
    input logic host_queue_ready,
    output logic queue_life_apply_hold,
    output logic track_host_queue_drop_valid,
    output csl_queue_drop_t track_host_queue_drop
);

  localparam int unsigned COUNT_W = $clog2(CSL_DUMP_QUEUE_DEPTH + 1);

  logic                    queue_push_ready;
  logic [     COUNT_W-1:0] queue_count;
  logic                    queue_full;
  logic                    push_marker;
  logic                    push_room;
  logic                    push_accept;
  logic                    push_drop;
  logic [CSL_CHANNELS-1:0] gap;
  csl_dump_t               push_entry;

  // Admission
  assign push_marker = integ_queue_dump.start_marker || integ_queue_dump.apply_marker;
  assign push_room = push_marker ? queue_push_ready :
      (queue_count < COUNT_W'(CSL_DUMP_QUEUE_DUMPS));
  assign push_accept = integ_queue_push && push_room;
  assign push_drop = integ_queue_push && !push_room;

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

  assign queue_life_apply_hold = queue_count > COUNT_W'(CSL_DUMP_QUEUE_APPLY_LIMIT);

  // The full flag is seen through push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_full;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_full = queue_full;

  csl_fifo #(
      .DEPTH(CSL_DUMP_QUEUE_DEPTH),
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
      .count     (queue_count),
      .full      (queue_full)
  );

endmodule
