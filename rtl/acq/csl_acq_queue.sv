// Job queue of the acquisition unit, 16 jobs in a register file with
// pointers in reset flops, emptied at once by an abort
module csl_acq_queue
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         regs_queue_push,
    input csl_acq_job_t regs_queue_job,

    input logic ctrl_queue_flush,

    // The job is valid in the cycle after the pop
    input  logic         ctrl_queue_pop,
    output csl_acq_job_t queue_ctrl_job,

    output logic [CSL_ACQ_QUEUE_COUNT_W-1:0] queue_count
);

  localparam int unsigned JOB_W = $bits(csl_acq_job_t);

  logic [CSL_ACQ_QUEUE_ADDR_W-1:0] write_ptr;
  logic [CSL_ACQ_QUEUE_ADDR_W-1:0] read_ptr;
  logic                            push;
  logic                            pop;
  logic [               JOB_W-1:0] rdata;

  assign push = regs_queue_push && !ctrl_queue_flush;
  assign pop  = ctrl_queue_pop && !ctrl_queue_flush && queue_count != '0;

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      queue_count <= '0;
    end else if (ctrl_queue_flush) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      queue_count <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + CSL_ACQ_QUEUE_ADDR_W'(1);
      if (pop) read_ptr <= read_ptr + CSL_ACQ_QUEUE_ADDR_W'(1);
      queue_count <= queue_count + CSL_ACQ_QUEUE_COUNT_W'(push) - CSL_ACQ_QUEUE_COUNT_W'(pop);
    end
  end

  // Storage
  csl_rf_1r1w #(
      .WORDS(CSL_ACQ_QUEUE_DEPTH),
      .WIDTH(JOB_W)
  ) u_jobs (
      .clk       (clk),
      .write     (push),
      .write_addr(write_ptr),
      .wdata     (regs_queue_job),
      .read      (pop),
      .read_addr (read_ptr),
      .rdata     (rdata)
  );

  assign queue_ctrl_job = csl_acq_job_t'(rdata);

endmodule
