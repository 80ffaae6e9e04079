// Front end: sample acceptance, time base, input conditioning and packing.
// Each accepted sample is latched with the setup in force in its accept
// cycle, then passes DC removal, the two notches, the blanker,
// requantization and the servo and statistics counters in seven cycles. The
// next sample comes ten cycles later at the earliest, so the latched values
// hold for the whole pass. Finished blocks go to the tracking path together
// with the strobe that falls in them.
module csl_front
  import csl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                fe_valid,
    input  logic             [             3:0] fe_i,
    input  logic             [             3:0] fe_q,
    input  logic                                host_front_input_enable,
    input  csl_ic_cfg_t                         host_front_ic_cfg,
    input  logic                                host_front_thresh_write,
    input  logic             [CSL_THRESH_W-1:0] host_front_thresh_value,
    input  csl_compare_t                        host_front_pps_cmp,
    input  logic             [            23:0] host_front_pps_width,
    input  logic                                host_front_pps_arm,
    input  logic                                host_front_pps_disarm,
    input  csl_compare_t                        host_front_stb_cmp,
    input  logic                                host_front_stb_arm,
    input  logic                                host_front_stb_disarm,
    input  logic                                host_front_meas_done,
    output logic                                front_host_pps_armed,
    output logic                                front_host_stb_armed,
    output logic                                front_host_pps_refused,
    output logic                                front_host_stb_refused,
    output logic                                front_host_pps_pulse,
    output logic                                front_host_strobe_taken,
    output logic                                front_host_strobe_busy_refused,
    output logic                                front_host_proto_error,
    output logic             [            63:0] front_host_sample_count,
    output logic             [            31:0] front_host_strobe_count,
    output logic             [            63:0] front_host_strobe_last,
    output csl_ic_stat_t                        front_host_ic_stat,
    input  logic                                host_front_win_valid,
    input  csl_win_req_t                        host_front_win_req,
    output logic                                front_host_win_done,
    output csl_win_rsp_t                        front_host_win_rsp,
    output logic                                front_acq_valid,
    output csl_cond_sample_t                    front_acq_sample,
    output logic                                front_track_block_valid,
    output csl_block_t                          front_track_block,
    output csl_strobe_t                         front_track_strobe,
    output logic                                pps_out
);

  localparam int unsigned WINDOW_W = $clog2(CSL_SERVO_WINDOW);
  localparam int unsigned BLANK_THRESH_W = CSL_COND_W + 1;

  // Window offsets of the notch and blanker registers
  localparam logic [9:0] WIN_NOTCH1_CTRL = 10'h000;
  localparam logic [9:0] WIN_NOTCH1_EST = 10'h004;
  localparam logic [9:0] WIN_NOTCH2_CTRL = 10'h008;
  localparam logic [9:0] WIN_NOTCH2_EST = 10'h00C;
  localparam logic [9:0] WIN_BLANK_CTRL = 10'h010;
  localparam logic [9:0] WIN_BLANK_THRESH = 10'h014;
  localparam logic [9:0] WIN_BLANK_COUNT = 10'h018;

  typedef struct packed {
    logic       enable;
    logic       freeze;
    logic [2:0] pole;
    logic [3:0] step;
  } notch_cfg_t;

  typedef struct packed {
    logic                      enable;
    logic [7:0]                holdoff;
    logic [BLANK_THRESH_W-1:0] thresh;
  } blank_cfg_t;

  localparam notch_cfg_t NOTCH_CFG_RESET = '{
      enable: 1'b0,
      freeze: 1'b0,
      pole: 3'd4,
      step: 4'd8
  };
  localparam blank_cfg_t BLANK_CFG_RESET = '{enable: 1'b0, holdoff: 8'd0, thresh: '1};

  logic                                 timebase_sample_accept;
  logic        [CSL_SAMPLE_COUNT_W-1:0] timebase_sample_count;
  logic                                 timebase_pps_fire;
  logic                                 timebase_pps_refused;
  logic                                 strobe_stb_refused;
  logic                                 block_end;
  logic                                 window_end;

  logic                                 sample_valid_s1;
  logic                                 sample_valid_s2;
  logic                                 sample_valid_s3;
  logic                                 sample_valid_s4;
  logic                                 sample_valid_s5;
  logic                                 sample_valid_s6;
  logic                                 sample_valid_s7;
  logic        [          CSL_FE_W-1:0] sample_code_i_s1;
  logic        [          CSL_FE_W-1:0] sample_code_q_s1;
  logic        [      CSL_THRESH_W-1:0] sample_thresh_s1;
  csl_ic_cfg_t                          sample_cfg_s1;
  logic        [CSL_SAMPLE_INDEX_W-1:0] sample_index_s1;
  logic        [ CSL_BLOCK_INDEX_W-1:0] sample_block_s1;
  logic                                 sample_window_last_s1;
  logic                                 sample_pps_s1;
  notch_cfg_t                           notch1_cfg;
  notch_cfg_t                           notch2_cfg;
  blank_cfg_t                           blank_cfg;
  notch_cfg_t                           sample_notch1_s1;
  notch_cfg_t                           sample_notch2_s1;
  blank_cfg_t                           sample_blank_s1;

  logic signed [        CSL_COND_W-1:0] dc_notch_value_i_s2;
  logic signed [        CSL_COND_W-1:0] dc_notch_value_q_s2;
  logic signed [                  15:0] dc_host_estimate_i;
  logic signed [                  15:0] dc_host_estimate_q;
  logic signed [        CSL_COND_W-1:0] notch1_value_i_s3;
  logic signed [        CSL_COND_W-1:0] notch1_value_q_s3;
  logic signed [        CSL_COND_W-1:0] notch2_value_i_s4;
  logic signed [        CSL_COND_W-1:0] notch2_value_q_s4;
  logic signed [        CSL_COND_W-1:0] blank_requant_value_i_s5;
  logic signed [        CSL_COND_W-1:0] blank_requant_value_q_s5;
  logic                                 blank_flag_s5;
  logic        [ CSL_BLOCK_SAMPLES-1:0] blank_block_mask;
  logic        [                  31:0] notch1_host_estimate;
  logic        [                  31:0] notch2_host_estimate;
  logic        [                  31:0] blank_host_count;
  logic                                 requant_packer_sign_i_s7;
  logic                                 requant_packer_mag_i_s7;
  logic                                 requant_packer_sign_q_s7;
  logic                                 requant_packer_mag_q_s7;
  csl_block_t                           packer_block;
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
      .timebase_pps_refused   (timebase_pps_refused),
      .timebase_pps_pulse     (front_host_pps_pulse),
      .pps_out                (pps_out)
  );

  assign front_host_sample_count = timebase_sample_count;

  // Refused arms
  // Both reach the host a cycle late, because the arm checks start at the
  // host's own ports and leave no time for a path back to it. The host only
  // counts them and sets an error bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_host_pps_refused <= 1'b0;
      front_host_stb_refused <= 1'b0;
    end else begin
      front_host_pps_refused <= timebase_pps_refused;
      front_host_stb_refused <= strobe_stb_refused;
    end
  end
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
      sample_notch1_s1 <= notch1_cfg;
      sample_notch2_s1 <= notch2_cfg;
      sample_blank_s1 <= blank_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s1 <= 1'b0;
      sample_valid_s2 <= 1'b0;
      sample_valid_s3 <= 1'b0;
      sample_valid_s4 <= 1'b0;
      sample_valid_s5 <= 1'b0;
      sample_valid_s6 <= 1'b0;
      sample_valid_s7 <= 1'b0;
    end else begin
      sample_valid_s1 <= timebase_sample_accept;
      sample_valid_s2 <= sample_valid_s1;
      sample_valid_s3 <= sample_valid_s2;
      sample_valid_s4 <= sample_valid_s3;
      sample_valid_s5 <= sample_valid_s4;
      sample_valid_s6 <= sample_valid_s5;
      sample_valid_s7 <= sample_valid_s6;
    end
  end

  // DC removal
  csl_ic_dc u_dc_i (
      .clk               (clk),
      .rst_n             (rst_n),
      .front_dc_valid_s1 (sample_valid_s1),
      .front_dc_sample_s1(sample_code_i_s1),
      .front_dc_enable_s1(sample_cfg_s1.dc_enable),
      .front_dc_shift_s1 (sample_cfg_s1.dc_shift),
      .dc_notch_value_s2 (dc_notch_value_i_s2),
      .dc_host_estimate  (dc_host_estimate_i)
  );

  csl_ic_dc u_dc_q (
      .clk               (clk),
      .rst_n             (rst_n),
      .front_dc_valid_s1 (sample_valid_s1),
      .front_dc_sample_s1(sample_code_q_s1),
      .front_dc_enable_s1(sample_cfg_s1.dc_enable),
      .front_dc_shift_s1 (sample_cfg_s1.dc_shift),
      .dc_notch_value_s2 (dc_notch_value_q_s2),
      .dc_host_estimate  (dc_host_estimate_q)
  );

  // Notch filters
  csl_ic_notch u_notch1 (
      .clk                (clk),
      .rst_n              (rst_n),
      .front_notch_valid  (sample_valid_s2),
      .front_notch_x_i    (dc_notch_value_i_s2),
      .front_notch_x_q    (dc_notch_value_q_s2),
      .front_notch_enable (sample_notch1_s1.enable),
      .front_notch_freeze (sample_notch1_s1.freeze),
      .front_notch_pole   (sample_notch1_s1.pole),
      .front_notch_step   (sample_notch1_s1.step),
      .notch_front_y_i    (notch1_value_i_s3),
      .notch_front_y_q    (notch1_value_q_s3),
      .notch_host_estimate(notch1_host_estimate)
  );

  csl_ic_notch u_notch2 (
      .clk                (clk),
      .rst_n              (rst_n),
      .front_notch_valid  (sample_valid_s3),
      .front_notch_x_i    (notch1_value_i_s3),
      .front_notch_x_q    (notch1_value_q_s3),
      .front_notch_enable (sample_notch2_s1.enable),
      .front_notch_freeze (sample_notch2_s1.freeze),
      .front_notch_pole   (sample_notch2_s1.pole),
      .front_notch_step   (sample_notch2_s1.step),
      .notch_front_y_i    (notch2_value_i_s4),
      .notch_front_y_q    (notch2_value_q_s4),
      .notch_host_estimate(notch2_host_estimate)
  );

  // Pulse blanker
  csl_ic_blank u_blank (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_blank_valid     (sample_valid_s4),
      .front_blank_v_i       (notch2_value_i_s4),
      .front_blank_v_q       (notch2_value_q_s4),
      .front_blank_sample    (sample_index_s1),
      .front_blank_enable    (sample_blank_s1.enable),
      .front_blank_holdoff   (sample_blank_s1.holdoff),
      .front_blank_thresh    (sample_blank_s1.thresh),
      .blank_front_value_i   (blank_requant_value_i_s5),
      .blank_front_value_q   (blank_requant_value_q_s5),
      .blank_front_blank     (blank_flag_s5),
      .blank_front_block_mask(blank_block_mask),
      .blank_host_count      (blank_host_count)
  );

  // Acquisition tap
  assign front_acq_valid = sample_valid_s5;
  assign front_acq_sample.count = {sample_block_s1, sample_index_s1};
  assign front_acq_sample.i = blank_requant_value_i_s5;
  assign front_acq_sample.q = blank_requant_value_q_s5;
  assign front_acq_sample.blank = blank_flag_s5;

  // Requantization
  csl_ic_requant u_requant_i (
      .clk                     (clk),
      .front_requant_valid_s5  (sample_valid_s5),
      .front_requant_valid_s6  (sample_valid_s6),
      .blank_requant_value_s5  (blank_requant_value_i_s5),
      .front_requant_thresh_s1 (sample_thresh_s1),
      .front_requant_one_bit_s1(sample_cfg_s1.one_bit),
      .requant_packer_sign_s7  (requant_packer_sign_i_s7),
      .requant_packer_mag_s7   (requant_packer_mag_i_s7)
  );

  csl_ic_requant u_requant_q (
      .clk                     (clk),
      .front_requant_valid_s5  (sample_valid_s5),
      .front_requant_valid_s6  (sample_valid_s6),
      .blank_requant_value_s5  (blank_requant_value_q_s5),
      .front_requant_thresh_s1 (sample_thresh_s1),
      .front_requant_one_bit_s1(sample_cfg_s1.one_bit),
      .requant_packer_sign_s7  (requant_packer_sign_q_s7),
      .requant_packer_mag_s7   (requant_packer_mag_q_s7)
  );

  // Servo and statistics
  csl_ic_servo u_servo (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .front_servo_window_end    (window_end),
      .front_servo_valid_s7      (sample_valid_s7),
      .front_servo_window_last_s1(sample_window_last_s1),
      .requant_servo_mag_i_s7    (requant_packer_mag_i_s7),
      .requant_servo_mag_q_s7    (requant_packer_mag_q_s7),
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
      .front_packer_valid_s7   (sample_valid_s7),
      .front_packer_sample_s1  (sample_index_s1),
      .front_packer_block_s1   (sample_block_s1),
      .front_packer_pps_s1     (sample_pps_s1),
      .requant_packer_sign_i_s7(requant_packer_sign_i_s7),
      .requant_packer_mag_i_s7 (requant_packer_mag_i_s7),
      .requant_packer_sign_q_s7(requant_packer_sign_q_s7),
      .requant_packer_mag_q_s7 (requant_packer_mag_q_s7),
      .packer_track_block_valid(front_track_block_valid),
      .packer_track_block      (packer_block),
      .packer_strobe_pps_valid (packer_strobe_pps_valid),
      .packer_strobe_pps_sample(packer_strobe_pps_sample)
  );

  // The packer leaves the blank mask at 0, and the blanker's mask of the
  // same block replaces it.
  always_comb begin
    front_track_block = packer_block;
    front_track_block.blank = blank_block_mask;
  end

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
      .strobe_host_refused      (strobe_stb_refused),
      .strobe_host_taken        (front_host_strobe_taken),
      .strobe_host_busy_refused (front_host_strobe_busy_refused),
      .strobe_host_count        (front_host_strobe_count),
      .strobe_host_last         (front_host_strobe_last)
  );

  // Notch and blanker registers
  // A write takes effect in the cycle after the request and answers in that
  // cycle with done.
  logic        win_write;
  logic        win_error;
  logic [31:0] win_rdata;

  assign win_write = host_front_win_valid && host_front_win_req.write;

  always_comb begin
    win_error = 1'b0;
    win_rdata = '0;
    unique case (host_front_win_req.addr)
      WIN_NOTCH1_CTRL:
      win_rdata = {
        20'd0, notch1_cfg.step, 1'b0, notch1_cfg.pole, 2'd0, notch1_cfg.freeze, notch1_cfg.enable
      };
      WIN_NOTCH1_EST: begin
        win_rdata = notch1_host_estimate;
        win_error = host_front_win_req.write;
      end
      WIN_NOTCH2_CTRL:
      win_rdata = {
        20'd0, notch2_cfg.step, 1'b0, notch2_cfg.pole, 2'd0, notch2_cfg.freeze, notch2_cfg.enable
      };
      WIN_NOTCH2_EST: begin
        win_rdata = notch2_host_estimate;
        win_error = host_front_win_req.write;
      end
      WIN_BLANK_CTRL: win_rdata = {16'd0, blank_cfg.holdoff, 7'd0, blank_cfg.enable};
      WIN_BLANK_THRESH: win_rdata = 32'(blank_cfg.thresh);
      WIN_BLANK_COUNT: begin
        win_rdata = blank_host_count;
        win_error = host_front_win_req.write;
      end
      default: win_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notch1_cfg <= NOTCH_CFG_RESET;
      notch2_cfg <= NOTCH_CFG_RESET;
      blank_cfg  <= BLANK_CFG_RESET;
    end else if (win_write) begin
      unique case (host_front_win_req.addr)
        WIN_NOTCH1_CTRL: begin
          notch1_cfg.enable <= host_front_win_req.wdata[0];
          notch1_cfg.freeze <= host_front_win_req.wdata[1];
          notch1_cfg.pole   <= host_front_win_req.wdata[6:4];
          notch1_cfg.step   <= host_front_win_req.wdata[11:8];
        end
        WIN_NOTCH2_CTRL: begin
          notch2_cfg.enable <= host_front_win_req.wdata[0];
          notch2_cfg.freeze <= host_front_win_req.wdata[1];
          notch2_cfg.pole   <= host_front_win_req.wdata[6:4];
          notch2_cfg.step   <= host_front_win_req.wdata[11:8];
        end
        WIN_BLANK_CTRL: begin
          blank_cfg.enable  <= host_front_win_req.wdata[0];
          blank_cfg.holdoff <= host_front_win_req.wdata[15:8];
        end
        WIN_BLANK_THRESH: blank_cfg.thresh <= host_front_win_req.wdata[BLANK_THRESH_W-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_host_win_done <= 1'b0;
    end else begin
      front_host_win_done <= host_front_win_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (host_front_win_valid) begin
      front_host_win_rsp.error <= win_error;
      front_host_win_rsp.rdata <= (win_error || host_front_win_req.write) ? '0 : win_rdata;
    end
  end

endmodule
