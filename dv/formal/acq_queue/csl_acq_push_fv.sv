// Register window and job queue with requests in any cycle: no push into a full queue
module csl_acq_push_fv
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            host_acq_win_valid,
    input csl_win_req_t    host_acq_win_req,
    input logic            ctrl_queue_pop,
    input logic            ctrl_queue_flush,
    input logic            ctrl_regs_busy,
    input logic            ctrl_regs_capture,
    input logic            ctrl_regs_aborting,
    input logic [CSL_ACQ_SNAP_LEN_W-1:0] ctrl_regs_snap_len,
    input logic            ctrl_regs_post,
    input csl_acq_result_t ctrl_regs_result
);

  logic                             acq_host_win_done;
  csl_win_rsp_t                     acq_host_win_rsp;
  logic                             regs_queue_push;
  csl_acq_job_t                     regs_queue_job;
  logic                             regs_ctrl_abort;
  csl_acq_template_t                regs_post_template;
  logic                             regs_ctrl_result_room;
  csl_acq_job_t                     queue_ctrl_job;
  logic [CSL_ACQ_QUEUE_COUNT_W-1:0] queue_count;
  logic                             aborting_before = 1'b0;
  logic                             started = 1'b0;

  csl_acq_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_acq_win_valid   (host_acq_win_valid),
      .host_acq_win_req     (host_acq_win_req),
      .acq_host_win_done    (acq_host_win_done),
      .acq_host_win_rsp     (acq_host_win_rsp),
      .regs_queue_push      (regs_queue_push),
      .regs_queue_job       (regs_queue_job),
      .regs_ctrl_abort      (regs_ctrl_abort),
      .regs_post_template   (regs_post_template),
      .queue_regs_count     (queue_count),
      .ctrl_regs_busy       (ctrl_regs_busy),
      .ctrl_regs_capture    (ctrl_regs_capture),
      .ctrl_regs_aborting   (ctrl_regs_aborting),
      .ctrl_regs_snap_len   (ctrl_regs_snap_len),
      .ctrl_regs_post       (ctrl_regs_post),
      .ctrl_regs_result     (ctrl_regs_result),
      .regs_ctrl_result_room(regs_ctrl_result_room)
  );

  csl_acq_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_queue_push (regs_queue_push),
      .regs_queue_job  (regs_queue_job),
      .ctrl_queue_flush(ctrl_queue_flush),
      .ctrl_queue_pop  (ctrl_queue_pop),
      .queue_ctrl_job  (queue_ctrl_job),
      .queue_count     (queue_count)
  );

  always_ff @(posedge clk) begin
    started <= 1'b1;
    aborting_before <= ctrl_regs_aborting;
  end

  // Environment: a flush comes only after ABORT was shown, as the engine
  // makes it; requests are free in every cycle
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) begin
      assume (!ctrl_queue_flush || (aborting_before && ctrl_regs_aborting));
      assume (!ctrl_regs_post || regs_ctrl_result_room);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_push_has_room : assert (!regs_queue_push || 32'(queue_count) < CSL_ACQ_QUEUE_DEPTH);
      a_count_range : assert (32'(queue_count) <= CSL_ACQ_QUEUE_DEPTH);
      a_no_push_in_flush : assert (!(regs_queue_push && ctrl_queue_flush));
    end
  end

endmodule
