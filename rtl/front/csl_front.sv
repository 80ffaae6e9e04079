// Front end: sample acceptance, time base, input conditioning and packing.
// Each accepted sample is latched with the setup in force in its accept
// cycle, then passes DC removal, requantization and the servo and statistics
// counters in four cycles. The next sample comes ten cycles later at the
// earliest, so the latched values hold for the whole pass. Finished blocks go
// to the tracking path together with the strobe that falls in them.
module csl_front
  import csl_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            fe_valid,
    input  logic         [             3:0] fe_i,
    input  logic         [             3:0] fe_q,
    input  logic                            host_front_input_enable,
    input  csl_ic_cfg_t                     host_front_ic_cfg,
    input  logic                            host_front_thresh_write,
    input  logic         [CSL_THRESH_W-1:0] host_front_thresh_value,
    input  csl_compare_t                    host_front_pps_cmp,
    input  logic         [            23:0] host_front_pps_width,
    input  logic                            host_front_pps_arm,
    input  logic                            host_front_pps_disarm,
    input  csl_compare_t                    host_front_stb_cmp,
    input  logic                            host_front_stb_arm,
    input  logic                            host_front_stb_disarm,
    input  logic                            host_front_meas_done,
    output logic                            front_host_pps_armed,
    output logic                            front_host_stb_armed,
    output logic                            front_host_pps_refused,
    output logic                            front_host_stb_refused,
    output logic                            front_host_pps_pulse,
    output logic                            front_host_strobe_taken,
    output logic                            front_host_strobe_busy_refused,
    output logic                            front_host_proto_error,
    output logic         [            63:0] front_host_sample_count,
    output logic         [            31:0] front_host_strobe_count,
    output logic         [            63:0] front_host_strobe_last,
    output csl_ic_stat_t                    front_host_ic_stat,
    output logic                            front_track_block_valid,
    output csl_block_t                      front_track_block,
    output csl_strobe_t                     front_track_strobe,
    output logic                            pps_out
);

  localparam int unsigned WINDOW_W = $clog2(CSL_SERVO_WINDOW);

  logic                                 timebase_sample_accept;
  logic        [CSL_SAMPLE_COUNT_W-1:0] timebase_sample_count;
  logic                                 timebase_pps_fire;
  logic                                 block_end;
  logic                                 window_end;

  logic                                 sample_valid_s1;
  logic                                 sample_valid_s2;
  logic                                 sample_valid_s3;
  logic                                 sample_valid_s4;
  logic        [          CSL_FE_W-1:0] sample_code_i_s1;
  logic        [          CSL_FE_W-1:0] sample_code_q_s1;
  logic        [      CSL_THRESH_W-1:0] sample_thresh_s1;
  csl_ic_cfg_t                          sample_cfg_s1;
  logic        [CSL_SAMPLE_INDEX_W-1:0] sample_index_s1;
  logic        [ CSL_BLOCK_INDEX_W-1:0] sample_block_s1;
  logic                                 sample_window_last_s1;
  logic                                 sample_pps_s1;

  logic signed [        CSL_COND_W-1:0] dc_requant_value_i_s2;
  logic signed [        CSL_COND_W-1:0] dc_requant_value_q_s2;
  logic signed [                  15:0] dc_host_estimate_i;
  logic signed [                  15:0] dc_host_estimate_q;
  logic                                 requant_packer_sign_i_s4;
  logic                                 requant_packer_mag_i_s4;
  logic                                 requant_packer_sign_q_s4;
  logic                                 requant_packer_mag_q_s4;
  logic        [      CSL_THRESH_W-1:0] servo_front_thresh;
  logic        [         CSL_OCC_W-1:0] servo_host_occupancy;
  logic        [                  31:0] timebase_proto_errors;
  logic                                 packer_strobe_pps_valid;
  logic        [CSL_SAMPLE_INDEX_W-1:0] packer_strobe_pps_sample;

  // Time base
  csl_timebase u_timebase (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fe_valid               (fe_valid),
      .host_front_input_enable(host_front_input_enable),
      .host_front_pps_cmp     (host_front_pps_cmp),
      .host_front_pps_width   (host_front_pps_width),
      .host_front_pps_arm     (host_front_pps_arm),
      .host_front_pps_disarm  (host_front_pps_disarm),
      .timebase_sample_accept (timebase_sample_accept),
      .timebase_sample_count  (timebase_sample_count),
      .timebase_pps_fire      (timebase_pps_fire),
      .timebase_proto_error   (front_host_proto_error),
      .timebase_proto_errors  (timebase_proto_errors),
      .timebase_pps_armed     (front_host_pps_armed),
      .timebase_pps_refused   (front_host_pps_refused),
      .timebase_pps_pulse     (front_host_pps_pulse),
      .pps_out                (pps_out)
  );

  assign front_host_sample_count = timebase_sample_count;
  assign block_end = timebase_sample_accept
      && (timebase_sample_count[CSL_SAMPLE_INDEX_W-1:0] == '1);
  assign window_end = timebase_sample_accept && (timebase_sample_count[WINDOW_W-1:0] == '1);

  // Sample latch
  // These registers hold from one accept to the next, so every stage below
  // reads them directly. A threshold write in the accept cycle already counts.
  always_ff @(posedge clk) begin
    if (timebase_sample_accept) begin
      sample_code_i_s1 <= fe_i;
      sample_code_q_s1 <= fe_q;
      sample_thresh_s1 <= host_front_thresh_write ? host_front_thresh_value : servo_front_thresh;
      sample_cfg_s1 <= host_front_ic_cfg;
      sample_index_s1 <= timebase_sample_count[CSL_SAMPLE_INDEX_W-1:0];
      sample_block_s1 <= timebase_sample_count[CSL_SAMPLE_COUNT_W-1:CSL_SAMPLE_INDEX_W];
      sample_window_last_s1 <= timebase_sample_count[WINDOW_W-1:0] == '1;
      sample_pps_s1 <= timebase_pps_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s1 <= 1'b0;
      sample_valid_s2 <= 1'b0;
      sample_valid_s3 <= 1'b0;
      sample_valid_s4 <= 1'b0;
    end else begin
      sample_valid_s1 <= timebase_sample_accept;
      sample_valid_s2 <= sample_valid_s1;
      sample_valid_s3 <= sample_valid_s2;
      sample_valid_s4 <= sample_valid_s3;
    end
  end

  // DC removal
  csl_ic_dc u_dc_i (
      .clk                (clk),
      .rst_n              (rst_n),
      .front_dc_valid_s1  (sample_valid_s1),
      .front_dc_sample_s1 (sample_code_i_s1),
      .front_dc_enable_s1 (sample_cfg_s1.dc_enable),
      .front_dc_shift_s1  (sample_cfg_s1.dc_shift),
      .dc_requant_value_s2(dc_requant_value_i_s2),
      .dc_host_estimate   (dc_host_estimate_i)
  );

  csl_ic_dc u_dc_q (
      .clk                (clk),
      .rst_n              (rst_n),
      .front_dc_valid_s1  (sample_valid_s1),
      .front_dc_sample_s1 (sample_code_q_s1),
      .front_dc_enable_s1 (sample_cfg_s1.dc_enable),
      .front_dc_shift_s1  (sample_cfg_s1.dc_shift),
      .dc_requant_value_s2(dc_requant_value_q_s2),
      .dc_host_estimate   (dc_host_estimate_q)
  );

  // Notch filters and pulse blanker
  // Their place is here, between DC removal and requantization. Until they
  // are built the conditioned values pass straight on and blank bits are 0.

  // Requantization
  csl_ic_requant u_requant_i (
      .clk                     (clk),
      .front_requant_valid_s2  (sample_valid_s2),
      .front_requant_valid_s3  (sample_valid_s3),
      .dc_requant_value_s2     (dc_requant_value_i_s2),
      .front_requant_thresh_s1 (sample_thresh_s1),
      .front_requant_one_bit_s1(sample_cfg_s1.one_bit),
      .requant_packer_sign_s4  (requant_packer_sign_i_s4),
      .requant_packer_mag_s4   (requant_packer_mag_i_s4)
  );

  csl_ic_requant u_requant_q (
      .clk                     (clk),
      .front_requant_valid_s2  (sample_valid_s2),
      .front_requant_valid_s3  (sample_valid_s3),
      .dc_requant_value_s2     (dc_requant_value_q_s2),
      .front_requant_thresh_s1 (sample_thresh_s1),
      .front_requant_one_bit_s1(sample_cfg_s1.one_bit),
      .requant_packer_sign_s4  (requant_packer_sign_q_s4),
      .requant_packer_mag_s4   (requant_packer_mag_q_s4)
  );

  // Servo and statistics
  csl_ic_servo u_servo (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .front_servo_window_end    (window_end),
      .front_servo_valid_s4      (sample_valid_s4),
      .front_servo_window_last_s1(sample_window_last_s1),
      .requant_servo_mag_i_s4    (requant_packer_mag_i_s4),
      .requant_servo_mag_q_s4    (requant_packer_mag_q_s4),
      .front_servo_enable_s1     (sample_cfg_s1.servo_enable),
      .front_servo_one_bit_s1    (sample_cfg_s1.one_bit),
      .front_servo_target_s1     (sample_cfg_s1.target),
      .front_servo_step_s1       (sample_cfg_s1.step),
      .host_front_thresh_write   (host_front_thresh_write),
      .host_front_thresh_value   (host_front_thresh_value),
      .servo_front_thresh        (servo_front_thresh),
      .servo_host_occupancy      (servo_host_occupancy)
  );

  csl_ic_hist u_hist (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .front_hist_valid_s1      (sample_valid_s1),
      .front_hist_window_last_s1(sample_window_last_s1),
      .front_hist_code_i_s1     (sample_code_i_s1),
      .front_hist_code_q_s1     (sample_code_q_s1),
      .hist_host_i              (front_host_ic_stat.hist_i),
      .hist_host_q              (front_host_ic_stat.hist_q)
  );

  assign front_host_ic_stat.thresh = servo_front_thresh;
  assign front_host_ic_stat.occupancy = servo_host_occupancy;
  assign front_host_ic_stat.dc_i = dc_host_estimate_i;
  assign front_host_ic_stat.dc_q = dc_host_estimate_q;
  assign front_host_ic_stat.proto_errors = timebase_proto_errors;

  // Packing
  csl_ic_packer u_packer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .front_packer_block_end  (block_end),
      .front_packer_valid_s4   (sample_valid_s4),
      .front_packer_sample_s1  (sample_index_s1),
      .front_packer_block_s1   (sample_block_s1),
      .front_packer_pps_s1     (sample_pps_s1),
      .requant_packer_sign_i_s4(requant_packer_sign_i_s4),
      .requant_packer_mag_i_s4 (requant_packer_mag_i_s4),
      .requant_packer_sign_q_s4(requant_packer_sign_q_s4),
      .requant_packer_mag_q_s4 (requant_packer_mag_q_s4),
      .packer_track_block_valid(front_track_block_valid),
      .packer_track_block      (front_track_block),
      .packer_strobe_pps_valid (packer_strobe_pps_valid),
      .packer_strobe_pps_sample(packer_strobe_pps_sample)
  );

  // Strobes
  csl_strobe_gen u_strobe (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .packer_strobe_block_valid(front_track_block_valid),
      .packer_strobe_block_index(front_track_block.index),
      .packer_strobe_pps_valid  (packer_strobe_pps_valid),
      .packer_strobe_pps_sample (packer_strobe_pps_sample),
      .host_front_stb_cmp       (host_front_stb_cmp),
      .host_front_stb_arm       (host_front_stb_arm),
      .host_front_stb_disarm    (host_front_stb_disarm),
      .host_front_meas_done     (host_front_meas_done),
      .strobe_track_strobe      (front_track_strobe),
      .strobe_host_armed        (front_host_stb_armed),
      .strobe_host_refused      (front_host_stb_refused),
      .strobe_host_taken        (front_host_strobe_taken),
      .strobe_host_busy_refused (front_host_strobe_busy_refused),
      .strobe_host_count        (front_host_strobe_count),
      .strobe_host_last         (front_host_strobe_last)
  );

endmodule
