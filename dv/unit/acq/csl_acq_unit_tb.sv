// Unit testbench top: csl_acq with its structs on flat ports, and a second
// peak list that takes chosen cells
module csl_acq_unit_tb
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Conditioned samples and blocks
    input logic                          front_acq_valid,
    input logic [CSL_SAMPLE_COUNT_W-1:0] in_sample_count,
    input logic [        CSL_COND_W-1:0] in_sample_i,
    input logic [        CSL_COND_W-1:0] in_sample_q,
    input logic                          in_sample_blank,
    input logic                          front_acq_block_valid,
    input logic [ CSL_BLOCK_INDEX_W-1:0] front_acq_block_index,

    // Code SRAM read port
    output logic                       acq_track_code_req,
    output logic [CSL_CODE_ADDR_W-1:0] acq_track_code_addr,
    input  logic                       track_acq_code_done,
    input  logic [CSL_CODE_DATA_W-1:0] track_acq_code_rdata,

    // Handover commands
    output logic                          acq_track_cmd_valid,
    output logic [                   2:0] out_cmd_op,
    output logic [     CSL_CHANNEL_W-1:0] out_cmd_channel,
    output logic [ CSL_BLOCK_INDEX_W-1:0] out_cmd_start_block,
    output logic [       CSL_PHASE_W-1:0] out_cmd_carr_phase,
    output logic [        CSL_FREQ_W-1:0] out_cmd_carr_freq,
    output logic [        CSL_RATE_W-1:0] out_cmd_code_rate,
    output logic [        CSL_FRAC_W-1:0] out_cmd_code_frac,
    output logic [        CSL_CHIP_W-1:0] out_cmd_code_chip,
    output logic [$bits(csl_setup_t)-1:0] out_cmd_setup,
    output logic [                  15:0] out_setup_bits,
    input  logic                          track_acq_cmd_done,
    input  logic [                   2:0] in_cmd_result,

    // Register window
    input  logic        host_acq_win_valid,
    input  logic        in_win_write,
    input  logic [ 9:0] in_win_addr,
    input  logic [31:0] in_win_wdata,
    output logic        acq_host_win_done,
    output logic        out_win_error,
    output logic [31:0] out_win_rdata,
    output logic        acq_host_done,

    // Peak list alone
    input  logic                                    in_list_clear,
    input  logic                                    in_list_valid,
    input  logic                                    in_list_last,
    input  logic [             CSL_ACQ_HYP_W-1:0]   in_list_hyp,
    input  logic [             CSL_ACQ_BIN_W-1:0]   in_list_bin,
    input  logic [           CSL_ACQ_POWER_W-1:0]   in_list_power,
    input  logic [               CSL_ACQ_LEN_W:0]   in_list_period,
    input  logic [        CSL_ACQ_SEP_HYPS_W-1:0]   in_list_sep_hyps,
    input  logic [        CSL_ACQ_SEP_BINS_W-1:0]   in_list_sep_bins,
    output logic [CSL_ACQ_PEAKS*$bits(csl_acq_peak_t)-1:0] out_list_peaks,
    output logic [           CSL_ACQ_FLOOR_W-1:0]   out_list_floor,
    output logic                                    out_list_done
);

  csl_cond_sample_t front_acq_sample;
  csl_cmd_t         acq_track_cmd;
  csl_win_req_t     host_acq_win_req;
  csl_win_rsp_t     acq_host_win_rsp;

  assign front_acq_sample.count = in_sample_count;
  assign front_acq_sample.i = in_sample_i;
  assign front_acq_sample.q = in_sample_q;
  assign front_acq_sample.blank = in_sample_blank;

  assign host_acq_win_req.write = in_win_write;
  assign host_acq_win_req.addr = in_win_addr;
  assign host_acq_win_req.wdata = in_win_wdata;

  assign out_cmd_op = acq_track_cmd.op;
  assign out_cmd_channel = acq_track_cmd.channel;
  assign out_cmd_start_block = acq_track_cmd.image.start_block;
  assign out_cmd_carr_phase = acq_track_cmd.image.carr_phase;
  assign out_cmd_carr_freq = acq_track_cmd.image.carr_freq;
  assign out_cmd_code_rate = acq_track_cmd.image.code_rate;
  assign out_cmd_code_frac = acq_track_cmd.image.code_frac;
  assign out_cmd_code_chip = acq_track_cmd.image.code_chip;
  assign out_cmd_setup = acq_track_cmd.image.setup;
  assign out_setup_bits = 16'($bits(csl_setup_t));

  assign out_win_error = acq_host_win_rsp.error;
  assign out_win_rdata = acq_host_win_rsp.rdata;

  csl_acq_cell_t                               list_cell;
  csl_acq_peak_t [CSL_ACQ_PEAKS-1:0]           list_peaks;

  assign list_cell.valid = in_list_valid;
  assign list_cell.counted = in_list_valid;
  assign list_cell.job_last = in_list_last;
  assign list_cell.hyp = in_list_hyp;
  assign list_cell.bin = in_list_bin;
  assign list_cell.power = in_list_power;
  assign out_list_peaks = list_peaks;

  csl_acq u_acq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .front_acq_valid      (front_acq_valid),
      .front_acq_sample     (front_acq_sample),
      .front_acq_block_valid(front_acq_block_valid),
      .front_acq_block_index(front_acq_block_index),
      .acq_track_code_req   (acq_track_code_req),
      .acq_track_code_addr  (acq_track_code_addr),
      .track_acq_code_done  (track_acq_code_done),
      .track_acq_code_rdata (track_acq_code_rdata),
      .acq_track_cmd_valid  (acq_track_cmd_valid),
      .acq_track_cmd        (acq_track_cmd),
      .track_acq_cmd_done   (track_acq_cmd_done),
      .track_acq_cmd_result (csl_result_e'(in_cmd_result)),
      .host_acq_win_valid   (host_acq_win_valid),
      .host_acq_win_req     (host_acq_win_req),
      .acq_host_win_done    (acq_host_win_done),
      .acq_host_win_rsp     (acq_host_win_rsp),
      .acq_host_done        (acq_host_done)
  );

  csl_acq_detect u_list (
      .clk                 (clk),
      .rst_n               (rst_n),
      .power_detect_cell   (list_cell),
      .ctrl_detect_clear   (in_list_clear),
      .ctrl_detect_period  (in_list_period),
      .ctrl_detect_sep_hyps(in_list_sep_hyps),
      .ctrl_detect_sep_bins(in_list_sep_bins),
      .detect_ctrl_peaks   (list_peaks),
      .detect_ctrl_floor   (out_list_floor),
      .detect_ctrl_done    (out_list_done)
  );

endmodule
