// Assertions on the front end, bound into csl_front
module csl_front_chk
  import csl_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     fe_valid,
    input logic                                     host_front_input_enable,
    input logic                                     timebase_sample_accept,
    input logic                                     block_end,
    input logic                                     front_host_proto_error,
    input logic                                     front_track_block_valid,
    input logic             [CSL_BLOCK_INDEX_W-1:0] front_track_block_index,
    input logic                                     front_track_strobe_valid,
    input logic                                     front_host_strobe_busy_refused,
    input logic                                     host_front_stb_arm,
    input logic             [CSL_SAMPLE_COUNT_W-1:0] host_front_stb_compare,
    input logic             [                 31:0] host_front_stb_period,
    input logic                                     host_front_pps_arm,
    input logic             [CSL_SAMPLE_COUNT_W-1:0] host_front_pps_compare,
    input logic             [                 31:0] host_front_pps_period,
    input logic             [     CSL_THRESH_W-1:0] servo_front_thresh,
    input logic                                     host_front_thresh_write,
    input logic             [     CSL_THRESH_W-1:0] host_front_thresh_value,
    input logic             [                  7:0] sample_step_s1,
    input logic                                     timebase_pps_fire,
    input logic             [                 23:0] host_front_pps_width,
    input logic                                     pps_out,
    input logic                                     host_front_win_valid,
    input logic                                     front_host_win_done,
    input logic                                     front_acq_valid,
    // The checks read the blank bit and values, not the count
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_cond_sample_t                         front_acq_sample
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SPACING_W = $clog2(CSL_BLOCK_CYCLES) + 1;

  logic [                  3:0] accept_age;
  logic                         accept_seen;
  logic                         sample_dropped;
  logic [        SPACING_W-1:0] block_age;
  logic                         block_seen;
  logic [CSL_BLOCK_INDEX_W-1:0] block_last;
  logic [                  5:0] sweep_wait;
  logic                         sweep_pending;
  logic [                 23:0] pps_high;
  logic [                 23:0] pps_expected;
  logic [     CSL_THRESH_W-1:0] thresh_last;
  logic                         thresh_grew;
  logic [     CSL_THRESH_W-1:0] thresh_change;

  // Cycle counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_age    <= '0;
      accept_seen   <= 1'b0;
      block_age     <= '0;
      block_seen    <= 1'b0;
      block_last    <= '0;
      sweep_wait    <= '0;
      sweep_pending <= 1'b0;
    end else begin
      if (timebase_sample_accept) begin
        accept_age  <= 4'd1;
        accept_seen <= 1'b1;
      end else if (accept_age != 4'hF) begin
        accept_age <= accept_age + 1'b1;
      end
      if (front_track_block_valid) begin
        block_age  <= SPACING_W'(1);
        block_seen <= 1'b1;
        block_last <= front_track_block_index;
      end else if (block_age != '1) begin
        block_age <= block_age + 1'b1;
      end
      if (block_end) begin
        sweep_wait    <= 6'd1;
        sweep_pending <= 1'b1;
      end else if (sweep_pending) begin
        sweep_wait <= sweep_wait + 1'b1;
        if (front_track_block_valid) begin
          sweep_pending <= 1'b0;
        end
      end
    end
  end

  // Protocol rule
  assert property (@(posedge clk) disable iff (!rst_n)
      timebase_sample_accept && accept_seen |-> accept_age >= 4'(CSL_SAMPLE_CYCLES));

  assert property (@(posedge clk) disable iff (!rst_n)
      timebase_sample_accept |-> fe_valid && host_front_input_enable);

  assign sample_dropped = fe_valid && host_front_input_enable && !timebase_sample_accept;

  assert property (@(posedge clk) disable iff (!rst_n) sample_dropped |=> front_host_proto_error);

  assert property (@(posedge clk) disable iff (!rst_n) !sample_dropped |=> !front_host_proto_error);

  // The strobe and PPS logic read the compare and period a cycle late
  assert property (@(posedge clk) disable iff (!rst_n)
      host_front_stb_arm |-> $stable(host_front_stb_compare) && $stable(host_front_stb_period));

  assert property (@(posedge clk) disable iff (!rst_n)
      host_front_pps_arm |-> $stable(host_front_pps_compare) && $stable(host_front_pps_period));

  // Block schedule
  assert property (@(posedge clk) disable iff (!rst_n)
      front_track_block_valid && block_seen |-> block_age >= SPACING_W'(CSL_BLOCK_CYCLES));

  assert property (@(posedge clk) disable iff (!rst_n)
      front_track_block_valid && block_seen |-> front_track_block_index == block_last + 1'b1);

  assert property (@(posedge clk) disable iff (!rst_n)
      front_track_block_valid |-> sweep_pending && sweep_wait == 6'(CSL_SWEEP_DELAY - 1));

  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_pending && !front_track_block_valid |-> sweep_wait < 6'(CSL_SWEEP_DELAY - 1));

  assert property (@(posedge clk) disable iff (!rst_n)
      front_track_strobe_valid || front_host_strobe_busy_refused |-> front_track_block_valid);

  // Threshold
  // A host write lands as written, and a servo step moves T by at most STEP.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_last <= '0;
    end else begin
      thresh_last <= servo_front_thresh;
    end
  end

  assign thresh_grew = servo_front_thresh > thresh_last;
  assign thresh_change = thresh_grew ? servo_front_thresh - thresh_last
                                     : thresh_last - servo_front_thresh;

  assert property (@(posedge clk) disable iff (!rst_n)
      host_front_thresh_write |=> servo_front_thresh == $past(
      host_front_thresh_value
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      !host_front_thresh_write |=> thresh_change <= CSL_THRESH_W'($past(
      sample_step_s1
  )));

  // PPS width
  // pps_out rises only after a PPS sample and stays high for PPS_WIDTH
  // cycles, counted again from a PPS that comes while it is high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_high     <= '0;
      pps_expected <= '0;
    end else begin
      if (timebase_pps_fire) begin
        pps_high     <= '0;
        pps_expected <= (host_front_pps_width == '0) ? 24'd1 : host_front_pps_width;
      end else if (pps_out) begin
        pps_high <= pps_high + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) timebase_pps_fire |=> pps_out);

  assert property (@(posedge clk) disable iff (!rst_n) $rose(pps_out) |-> $past(timebase_pps_fire));

  assert property (@(posedge clk) disable iff (!rst_n)
      pps_out && !timebase_pps_fire |=> pps_out == (pps_high < pps_expected));

  // Register window, one request at a time, done in the next cycle
  win_done_next :
  assert property (@(posedge clk) disable iff (!rst_n) host_front_win_valid |=> front_host_win_done);

  win_done_only_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) front_host_win_done |-> $past(
      host_front_win_valid
  ));

  win_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_front_win_valid |=> !host_front_win_valid);

  // Acquisition tap, once per accepted sample, blanked samples zero
  acq_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      timebase_sample_accept |-> ##5 front_acq_valid);

  acq_only_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) ##5 front_acq_valid |-> $past(
      timebase_sample_accept, 5
  ));

  acq_blank_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_acq_valid && front_acq_sample.blank |-> front_acq_sample.i == '0
      && front_acq_sample.q == '0);

endmodule

bind csl_front csl_front_chk u_front_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .fe_valid                      (fe_valid),
    .host_front_input_enable       (host_front_input_enable),
    .timebase_sample_accept        (timebase_sample_accept),
    .block_end                     (block_end),
    .front_host_proto_error        (front_host_proto_error),
    .front_track_block_valid       (front_track_block_valid),
    .front_track_block_index       (front_track_block.index),
    .front_track_strobe_valid      (front_track_strobe.valid),
    .front_host_strobe_busy_refused(front_host_strobe_busy_refused),
    .host_front_stb_arm            (host_front_stb_arm),
    .host_front_stb_compare        (host_front_stb_cmp.compare),
    .host_front_stb_period         (host_front_stb_cmp.period),
    .host_front_pps_arm            (host_front_pps_arm),
    .host_front_pps_compare        (host_front_pps_cmp.compare),
    .host_front_pps_period         (host_front_pps_cmp.period),
    .servo_front_thresh            (servo_front_thresh),
    .host_front_thresh_write       (host_front_thresh_write),
    .host_front_thresh_value       (host_front_thresh_value),
    .sample_step_s1                (sample_cfg_s1.step),
    .timebase_pps_fire             (timebase_pps_fire),
    .host_front_pps_width          (host_front_pps_width),
    .pps_out                       (pps_out),
    .host_front_win_valid          (host_front_win_valid),
    .front_host_win_done           (front_host_win_done),
    .front_acq_valid               (front_acq_valid),
    .front_acq_sample              (front_acq_sample)
);
