// Job queue of the acquisition unit with numbered jobs
module csl_acq_queue_fv
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         regs_queue_push,
    input csl_acq_job_t regs_queue_job,
    input logic         ctrl_queue_flush,
    input logic         ctrl_queue_pop
);

  localparam int unsigned NUMBER_W = 8;
  localparam int unsigned COUNT_W = CSL_ACQ_QUEUE_COUNT_W;

  csl_acq_job_t               queue_ctrl_job;
  logic         [COUNT_W-1:0] queue_count;

  csl_acq_queue u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_queue_push (regs_queue_push),
      .regs_queue_job  (regs_queue_job),
      .ctrl_queue_flush(ctrl_queue_flush),
      .ctrl_queue_pop  (ctrl_queue_pop),
      .queue_ctrl_job  (queue_ctrl_job),
      .queue_count     (queue_count)
  );

  logic                started = 1'b0;
  logic [NUMBER_W-1:0] pushed;
  logic [NUMBER_W-1:0] popped;
  logic                job_due;
  logic [NUMBER_W-1:0] job_expected;
  logic                flushed;

  always_ff @(posedge clk) started <= 1'b1;

  // Environment: the register side refuses a push into a full queue and
  // pushes nothing in the flush cycle
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (!regs_queue_push || 32'(queue_count) < CSL_ACQ_QUEUE_DEPTH);
      assume (!(regs_queue_push && ctrl_queue_flush));
      assume (regs_queue_job[NUMBER_W-1:0] == pushed);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
      job_due <= 1'b0;
      job_expected <= '0;
      flushed <= 1'b0;
    end else begin
      if (regs_queue_push) pushed <= pushed + 1'b1;
      if (ctrl_queue_flush) begin
        popped <= pushed;
      end else if (ctrl_queue_pop && queue_count != '0) begin
        popped <= popped + 1'b1;
      end
      job_due <= ctrl_queue_pop && queue_count != '0 && !ctrl_queue_flush;
      job_expected <= popped;
      flushed <= ctrl_queue_flush;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_count : assert (NUMBER_W'(queue_count) == pushed - popped);
      a_count_range : assert (32'(queue_count) <= CSL_ACQ_QUEUE_DEPTH);
      a_job_in_order : assert (!job_due || queue_ctrl_job[NUMBER_W-1:0] == job_expected);
      a_abort_empties : assert (!flushed || queue_count == '0);
    end
  end

  // Induction helpers: pointers and stored job numbers
  always_comb begin
    if (rst_n) begin
      assert (u_dut.write_ptr == CSL_ACQ_QUEUE_ADDR_W'(u_dut.read_ptr + queue_count));
    end
  end

  for (genvar offset = 0; offset < CSL_ACQ_QUEUE_DEPTH; offset++) begin : g_stored
    always_comb begin
      if (rst_n && offset < queue_count) begin
        assert (u_dut.u_jobs.u_rf.mem[CSL_ACQ_QUEUE_ADDR_W'(u_dut.read_ptr + offset)]
                 == popped + NUMBER_W'(offset));
      end
    end
  end

endmodule
