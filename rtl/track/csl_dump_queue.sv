// Ordered queue of dumps and start markers between the slots and the host
module csl_dump_queue
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic integ_queue_push,
    input csl_dump_t integ_queue_dump,
    output logic queue_host_valid,
    output csl_dump_t queue_host_dump,
    input logic host_queue_ready
);

  localparam int unsigned COUNT_W = $clog2(CSL_DUMP_QUEUE_DEPTH + 1);

  // The slots cannot wait, so the queue never applies backpressure. A push
  // into a full queue is caught by the bound checker, which reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               queue_push_ready;
  logic [COUNT_W-1:0] queue_count;
  logic               queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  csl_fifo #(
      .DEPTH(CSL_DUMP_QUEUE_DEPTH),
      .WIDTH($bits(csl_dump_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(integ_queue_push),
      .push_ready(queue_push_ready),
      .push_data (integ_queue_dump),
      .pop_valid (queue_host_valid),
      .pop_ready (host_queue_ready),
      .pop_data  (queue_host_dump),
      .count     (queue_count),
      .full      (queue_full)
  );

endmodule
