// Order checks on the acquisition job queue
module csl_acq_queue_order_chk
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   regs_queue_push,
    input csl_acq_job_t                           regs_queue_job,
    input logic                                   ctrl_queue_flush,
    input logic                                   ctrl_queue_pop,
    input csl_acq_job_t                           queue_ctrl_job,
    input logic         [CSL_ACQ_QUEUE_COUNT_W-1:0] queue_count
);

  localparam int unsigned POINTER_W = CSL_ACQ_QUEUE_ADDR_W + 1;

  // Copy of the queued jobs
  csl_acq_job_t                 shadow      [CSL_ACQ_QUEUE_DEPTH];
  logic         [POINTER_W-1:0] shadow_head;
  logic         [POINTER_W-1:0] shadow_tail;
  logic                         pop;
  logic                         job_due;
  csl_acq_job_t                 job_expected;

  assign pop = ctrl_queue_pop && !ctrl_queue_flush && queue_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head <= '0;
      shadow_tail <= '0;
      job_due     <= 1'b0;
    end else begin
      if (ctrl_queue_flush) begin
        shadow_head <= '0;
        shadow_tail <= '0;
      end else begin
        if (regs_queue_push) shadow_tail <= shadow_tail + 1'b1;
        if (pop) shadow_head <= shadow_head + 1'b1;
      end
      job_due <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_queue_push && !ctrl_queue_flush) begin
      shadow[shadow_tail[CSL_ACQ_QUEUE_ADDR_W-1:0]] <= regs_queue_job;
    end
    if (pop) job_expected <= shadow[shadow_head[CSL_ACQ_QUEUE_ADDR_W-1:0]];
  end

  // Environment of the proof: no push into a full queue or in a flush
  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_queue_push |-> 32'(queue_count) < CSL_ACQ_QUEUE_DEPTH);

  no_push_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_queue_push && ctrl_queue_flush));

  // Jobs leave once each in push order, the cycle after the pop
  count_matches_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      POINTER_W'(queue_count) == shadow_tail - shadow_head);

  jobs_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_due |-> queue_ctrl_job == job_expected);

  abort_empties :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_queue_flush |=> queue_count == '0);

endmodule

bind csl_acq_queue csl_acq_queue_order_chk u_csl_acq_queue_order_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_queue_push (regs_queue_push),
    .regs_queue_job  (regs_queue_job),
    .ctrl_queue_flush(ctrl_queue_flush),
    .ctrl_queue_pop  (ctrl_queue_pop),
    .queue_ctrl_job  (queue_ctrl_job),
    .queue_count     (queue_count)
);
