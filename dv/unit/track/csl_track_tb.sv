// Test wrapper of csl_track: flat command and update fields, internal probes
module csl_track_tb
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        block_valid,
    input logic [59:0] block_index,
    input logic        strobe_valid,
    input logic [ 3:0] strobe_sample,

    input  logic        cmd_valid,
    input  logic [ 2:0] cmd_op,
    input  logic [ 6:0] cmd_channel,
    input  logic [14:0] cmd_mask,
    input  logic [59:0] cmd_start_block,
    input  logic [31:0] cmd_carr_phase,
    input  logic [31:0] cmd_carr_freq,
    input  logic [31:0] cmd_code_rate,
    input  logic [31:0] cmd_code_frac,
    input  logic [19:0] cmd_code_chip,
    input  logic [19:0] cmd_code_len,
    input  logic [ 4:0] cmd_interval_epochs,
    input  logic [ 1:0] cmd_align,
    input  logic [ 1:0] cmd_sum_shift,
    input  logic        cmd_one_bit,
    input  logic [ 4:0] cmd_offset_early,
    input  logic [ 4:0] cmd_offset_very_early,
    input  logic [ 2:0] cmd_boc_log2,
    input  logic [ 7:0] cmd_sec_len,
    input  logic [ 6:0] cmd_sec_init,
    input  logic [ 7:0] cmd_sec_data_len,
    input  logic [ 6:0] cmd_sec_data_init,
    input  logic [26:0] cmd_lfsr_mask,
    input  logic [ 4:0] cmd_lfsr_stages,
    input  logic [255:0] cmd_loop_cfg,
    input  logic [15:0] cmd_sync_cfg,
    input  logic        cmd_shape_enable,
    input  logic [ 7:0] cmd_shape_first,
    input  logic [ 5:0] cmd_shape_step,
    output logic        cmd_done,
    output logic [ 2:0] cmd_result,

    // Acquisition command. Its image is loaded from the host command's image
    // fields beforehand, so it holds while the host issues other commands
    input  logic        acq_image_load,
    input  logic        acq_cmd_valid,
    input  logic [ 2:0] acq_cmd_op,
    input  logic [ 6:0] acq_cmd_channel,
    input  logic [14:0] acq_cmd_mask,
    output logic        acq_cmd_done,
    output logic [ 2:0] acq_cmd_result,

    input  logic [6:0] status_channel,
    output logic [2:0] status_state,
    output logic [1:0] status_generation,
    output logic       status_commit_pending,
    output logic       status_abort_pending,
    output logic       status_setup_version,
    output logic [2:0] status_last_result,

    input  logic [ 6:0] loop_channel,
    output logic [31:0] loop_status,

    input  logic        ctx_req,
    input  logic [ 6:0] ctx_channel,
    output logic        ctx_done,
    output logic [31:0] ctx_carr_phase,
    output logic [31:0] ctx_carr_freq,
    output logic [39:0] ctx_carr_cycles,
    output logic [31:0] ctx_code_frac,
    output logic [19:0] ctx_code_chip,
    output logic [31:0] ctx_code_rate,
    output logic [31:0] ctx_epoch_count,

    input  logic        update_valid,
    input  logic [ 6:0] update_channel,
    input  logic [59:0] update_target,
    input  logic [ 1:0] update_generation,
    input  logic        update_setup_version,
    input  logic        update_align_version,
    input  logic [ 4:0] update_flags,
    input  logic [31:0] update_carr_freq,
    input  logic [31:0] update_code_rate,
    input  logic [15:0] update_cycle_step,
    input  logic [31:0] update_phase_step,
    input  logic [15:0] update_cn0,
    input  logic [15:0] update_status_flags,
    input  logic [31:0] update_residual_phase,
    input  logic [31:0] update_residual_rate,
    output logic        update_missed,

    output logic       dump_valid,
    output logic [6:0] dump_channel,
    output logic [1:0] dump_generation,
    output logic       dump_start_marker,
    output logic       dump_apply_marker,
    output logic [63:0] dump_boundary,
    output logic [31:0] dump_carr_freq,
    output logic [31:0] dump_code_rate,
    output logic [14:0] dump_marker_mask,
    output logic [15:0] dump_marker_sync,
    output logic [255:0] dump_marker_loop,
    output logic       dump_last,
    output logic       dump_setup_version,
    output logic       dump_freq_committed,
    output logic       dump_gap,
    output logic       dump_first,
    output logic       dump_shape,
    output logic       drop_valid,
    output logic [6:0] drop_channel,
    input  logic       dump_ready,

    output logic       shape_valid,
    output logic [6:0] shape_channel,
    output logic [1:0] shape_generation,
    input  logic       shape_pop,

    output logic        meas_valid,
    output logic [ 6:0] meas_channel,
    output logic [ 2:0] meas_state,
    output logic [15:0] meas_cn0,
    output logic [15:0] meas_status,
    output logic [31:0] meas_residual,
    output logic [39:0] meas_carr_cycles,

    // Bank ports
    output logic [1:0] probe_ctx_en,
    output logic [1:0] probe_ctx_write,
    output logic [5:0] probe_ctx_addr0,
    output logic [5:0] probe_ctx_addr1,
    output logic [1:0] probe_setup_en,
    output logic [1:0] probe_setup_write,

    // Slot at the end of stage 1
    output logic        probe_slot_valid,
    output logic        probe_slot_active,
    output logic [ 6:0] probe_slot_channel,
    output logic [ 2:0] probe_slot_state,
    output logic [ 1:0] probe_slot_generation,
    output logic        probe_slot_start_apply,
    output logic        probe_slot_commit_apply,
    output logic [59:0] probe_slot_block,
    output logic [31:0] probe_slot_carr_freq,
    output logic [31:0] probe_slot_code_rate,
    output logic [31:0] probe_slot_carr_phase,
    output logic [39:0] probe_slot_carr_cycles,
    output logic [ 4:0] probe_slot_interval_count,
    output logic        probe_slot_setup_version,
    output logic        probe_slot_wrote_carr,
    output logic        probe_slot_wrote_rate,
    output logic        probe_slot_freq_committed,
    output logic        probe_slot_boundary_seen,
    output logic [ 4:0] probe_slot_offset_early,
    output logic [ 4:0] probe_slot_offset_very_early,
    output logic [ 4:0] probe_slot_interval_epochs,
    output logic [ 1:0] probe_slot_align,
    output logic [ 1:0] probe_slot_sum_shift,
    output logic        probe_slot_one_bit,
    output logic        probe_slot_shape_enable,
    output logic [ 7:0] probe_slot_shape_first,
    output logic [ 5:0] probe_slot_shape_step,

    // Marker reservations of the dump queue
    output logic [ 7:0] probe_marker_reserved
);

  // The test reads a few fields of the dump, the slot and the measurement,
  // and leaves the code memory idle
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off PINCONNECTEMPTY */
  csl_block_t     block;
  csl_strobe_t    strobe;
  csl_cmd_t       cmd;
  csl_ch_status_t status;
  csl_ctx_view_t  view;
  csl_update_t    update;
  csl_align_post_t align_post;
  csl_dump_t      dump;
  csl_result_e    result;
  csl_slot_t      slot;
  csl_cmd_t       acq_cmd;
  csl_start_t     acq_image;
  csl_result_e    acq_result;
  csl_marker_t    marker;
  csl_meas_t      meas;
  csl_queue_drop_t drop;
  csl_shape_t     shape;

  always_comb begin
    block                              = '0;
    block.index                        = block_index;
    strobe                             = '0;
    strobe.valid                       = strobe_valid;
    strobe.sample                      = strobe_sample;

    cmd                                = '0;
    cmd.op                             = csl_op_e'(cmd_op);
    cmd.channel                        = cmd_channel;
    cmd.mask                           = cmd_mask;
    cmd.image.start_block              = cmd_start_block;
    cmd.image.carr_phase               = cmd_carr_phase;
    cmd.image.carr_freq                = cmd_carr_freq;
    cmd.image.code_rate                = cmd_code_rate;
    cmd.image.code_frac                = cmd_code_frac;
    cmd.image.code_chip                = cmd_code_chip;
    cmd.image.setup.slot.code_len           = cmd_code_len;
    cmd.image.setup.slot.interval_epochs    = cmd_interval_epochs;
    cmd.image.setup.slot.align              = csl_align_e'(cmd_align);
    cmd.image.setup.slot.sum_shift          = cmd_sum_shift;
    cmd.image.setup.slot.one_bit            = cmd_one_bit;
    cmd.image.setup.slot.offset_early       = cmd_offset_early;
    cmd.image.setup.slot.offset_very_early  = cmd_offset_very_early;
    cmd.image.setup.slot.boc_log2           = cmd_boc_log2;
    cmd.image.setup.slot.sec_pilot_len      = cmd_sec_len;
    cmd.image.setup.slot.sec_pilot_init     = cmd_sec_init;
    cmd.image.setup.slot.sec_data_len       = cmd_sec_data_len;
    cmd.image.setup.slot.sec_data_init      = cmd_sec_data_init;
    cmd.image.setup.slot.lfsr[0].mask_pilot = cmd_lfsr_mask;
    cmd.image.setup.slot.lfsr[0].stages     = cmd_lfsr_stages;
    cmd.image.setup.loop_cfg           = cmd_loop_cfg;
    cmd.image.setup.sync_cfg           = cmd_sync_cfg;
    cmd.image.setup.slot.shape.enable  = cmd_shape_enable;
    cmd.image.setup.slot.shape.first   = cmd_shape_first;
    cmd.image.setup.slot.shape.step    = cmd_shape_step;

    acq_cmd                            = cmd;
    acq_cmd.image                      = acq_image;
    acq_cmd.op                         = csl_op_e'(acq_cmd_op);
    acq_cmd.channel                    = acq_cmd_channel;
    acq_cmd.mask                       = acq_cmd_mask;

    update                             = '0;
    update.target_block                = update_target;
    update.generation                  = update_generation;
    update.setup_version               = update_setup_version;
    update.carr_freq_valid             = update_flags[0];
    update.code_rate_valid             = update_flags[1];
    update.cycle_step_valid            = update_flags[2];
    update.status_valid                = update_flags[4];
    update.carr_freq                   = update_carr_freq;
    update.code_rate                   = update_code_rate;
    update.cycle_step                  = update_cycle_step;
    update.phase_step                  = update_phase_step;
    update.status.cn0                  = update_cn0;
    update.status.flags                = update_status_flags;
    update.status.residual_phase       = update_residual_phase;
    update.status.residual_rate        = update_residual_rate;

    align_post                         = '0;
    align_post.target_block            = update_target;
    align_post.generation              = update_generation;
    align_post.align_version           = update_align_version;
    align_post.align.valid             = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (acq_image_load) acq_image <= cmd.image;
  end

  csl_track u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .front_track_block_valid      (block_valid),
      .front_track_block            (block),
      .front_track_strobe           (strobe),
      .host_track_cmd_valid         (cmd_valid),
      .host_track_cmd               (cmd),
      .track_host_cmd_done          (cmd_done),
      .track_host_cmd_result        (result),
      .acq_track_cmd_valid          (acq_cmd_valid),
      .acq_track_cmd                (acq_cmd),
      .track_acq_cmd_done           (acq_cmd_done),
      .track_acq_cmd_result         (acq_result),
      .host_track_status_channel    (status_channel),
      .track_host_status            (status),
      .host_track_loop_channel      (loop_channel),
      .track_host_loop_status       (loop_status),
      .host_track_ctx_req           (ctx_req),
      .host_track_ctx_channel       (ctx_channel),
      .track_host_ctx_done          (ctx_done),
      .track_host_ctx               (view),
      .host_track_code_req          (1'b0),
      .host_track_code_write        (1'b0),
      .host_track_code_addr         ('0),
      .host_track_code_wdata        ('0),
      .track_host_code_done         (),
      .track_host_code_rdata        (),
      .acq_track_code_req           (1'b0),
      .acq_track_code_addr          ('0),
      .track_acq_code_done          (),
      .track_acq_code_rdata         (),
      .loop_track_update_valid      (update_valid),
      .loop_track_update_channel    (update_channel),
      .loop_track_update            (update),
      .track_host_update_missed     (update_missed),
      .sync_track_align_valid       (update_valid && update_flags[3]),
      .sync_track_align_channel     (update_channel),
      .sync_track_align             (align_post),
      .track_host_dump_valid        (dump_valid),
      .track_host_dump              (dump),
      .host_track_dump_ready        (dump_ready),
      .track_host_shape_valid       (shape_valid),
      .track_host_shape             (shape),
      .host_track_shape_pop         (shape_pop),
      .track_host_queue_drop_valid  (drop_valid),
      .track_host_queue_drop        (drop),
      .track_host_meas_valid        (meas_valid),
      .track_host_meas              (meas),
      .track_host_meas_strobe_sample(),
      .track_host_meas_strobe_index (),
      .host_track_meas_ready        (1'b1)
  );

  /* verilator lint_on PINCONNECTEMPTY */
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_result                   = 3'(result);
  assign acq_cmd_result               = 3'(acq_result);
  assign status_state                 = 3'(status.state);
  assign status_generation            = status.generation;
  assign status_commit_pending        = status.commit_pending;
  assign status_abort_pending         = status.abort_pending;
  assign status_setup_version         = status.setup_version;
  assign status_last_result           = 3'(status.last_result);

  assign ctx_carr_phase               = view.carr_phase;
  assign ctx_carr_freq                = view.carr_freq;
  assign ctx_carr_cycles              = view.carr_cycles;
  assign ctx_code_frac                = view.code_frac;
  assign ctx_code_chip                = view.code_chip;
  assign ctx_code_rate                = view.code_rate;
  assign ctx_epoch_count              = view.epoch_count;

  assign dump_channel                 = dump.channel;
  assign dump_generation              = dump.generation;
  assign dump_start_marker            = dump.start_marker;
  assign dump_apply_marker            = dump.apply_marker;
  assign dump_boundary                = dump.boundary;
  assign dump_carr_freq               = dump.carr_freq;
  assign dump_code_rate               = dump.code_rate;
  assign marker                       = csl_marker_t'(dump.sums);
  assign dump_marker_mask             = marker.mask;
  assign dump_marker_sync             = marker.sync_cfg;
  assign dump_marker_loop             = marker.loop_cfg;

  assign meas_channel                 = meas.channel;
  assign meas_state                   = 3'(meas.state);
  assign meas_cn0                     = meas.cn0;
  assign meas_status                  = meas.status;
  assign meas_residual                = meas.residual;
  assign meas_carr_cycles             = meas.carr_cycles;
  assign dump_last                    = dump.last;
  assign dump_setup_version           = dump.setup_version;
  assign dump_freq_committed          = dump.freq_committed;
  assign dump_gap                     = dump.gap;
  assign dump_first                   = dump.first;
  assign dump_shape                   = dump.shape;
  assign shape_channel                = shape.channel;
  assign shape_generation             = shape.generation;
  assign drop_channel                 = drop.channel;

  // Probes
  assign probe_ctx_en                 = u_dut.u_ctx_store.bank_en;
  assign probe_ctx_write              = u_dut.u_ctx_store.bank_write;
  assign probe_ctx_addr0              = u_dut.u_ctx_store.bank_addr[0];
  assign probe_ctx_addr1              = u_dut.u_ctx_store.bank_addr[1];
  assign probe_setup_en               = u_dut.u_ctx_store.bank_setup_en;
  assign probe_setup_write            = u_dut.u_ctx_store.bank_setup_write;

  assign slot                         = u_dut.prep_pad_slot_s5;
  assign probe_slot_valid             = slot.valid;
  assign probe_slot_active            = slot.active;
  assign probe_slot_channel           = slot.channel;
  assign probe_slot_state             = 3'(slot.state);
  assign probe_slot_generation        = slot.generation;
  assign probe_slot_start_apply       = slot.start_apply;
  assign probe_slot_commit_apply      = slot.commit_apply;
  assign probe_slot_block             = slot.block.index;
  assign probe_slot_carr_freq         = slot.ctx.carr_freq;
  assign probe_slot_code_rate         = slot.ctx.code_rate;
  assign probe_slot_carr_phase        = slot.ctx.carr_phase;
  assign probe_slot_carr_cycles       = slot.ctx.carr_cycles;
  assign probe_slot_interval_count    = slot.ctx.interval_count;
  assign probe_slot_setup_version     = slot.ctx.setup_version;
  assign probe_slot_wrote_carr        = slot.ctx.commit_wrote_carr;
  assign probe_slot_wrote_rate        = slot.ctx.commit_wrote_rate;
  assign probe_slot_freq_committed    = slot.ctx.freq_committed;
  assign probe_slot_boundary_seen     = slot.ctx.boundary_seen;
  assign probe_slot_offset_early      = slot.setup.offset_early;
  assign probe_slot_offset_very_early = slot.setup.offset_very_early;
  assign probe_slot_interval_epochs   = slot.setup.interval_epochs;
  assign probe_slot_align             = 2'(slot.setup.align);
  assign probe_slot_sum_shift         = slot.setup.sum_shift;
  assign probe_slot_one_bit           = slot.setup.one_bit;
  assign probe_slot_shape_enable      = slot.setup.shape.enable;
  assign probe_slot_shape_first       = slot.setup.shape.first;
  assign probe_slot_shape_step        = slot.setup.shape.step;
  assign probe_marker_reserved        = 8'(u_dut.u_dump_queue.reserved);

endmodule
