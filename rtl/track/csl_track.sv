// Tracking core: context banks, scheduler, channel lifecycle and slot pipeline.
// Each block is swept once through the 96 channels, one slot read per cycle,
// and every slot writes its context back exactly CSL_SLOT_LATENCY cycles after
// its read. Stage 1, padding, NCO, code generator and correlator make up the
// pipeline. Dumps and markers leave through the dump queue, strobes through
// the measurement buffer, and the loop status of merged updates is kept in
// the status store for measurement and the host.
module csl_track
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        front_track_block_valid,
    input csl_block_t  front_track_block,
    input csl_strobe_t front_track_strobe,

    input  logic        host_track_cmd_valid,
    input  csl_cmd_t    host_track_cmd,
    output logic        track_host_cmd_done,
    output csl_result_e track_host_cmd_result,

    input  logic        acq_track_cmd_valid,
    input  csl_cmd_t    acq_track_cmd,
    output logic        track_acq_cmd_done,
    output csl_result_e track_acq_cmd_result,

    input  logic           [CSL_CHANNEL_W-1:0] host_track_status_channel,
    output csl_ch_status_t                     track_host_status,

    input  logic [CSL_CHANNEL_W-1:0] host_track_loop_channel,
    output logic [             31:0] track_host_loop_status,

    input  logic                              host_track_ctx_req,
    input  logic          [CSL_CHANNEL_W-1:0] host_track_ctx_channel,
    output logic                              track_host_ctx_done,
    output csl_ctx_view_t                     track_host_ctx,

    input  logic                       host_track_code_req,
    input  logic                       host_track_code_write,
    input  logic [CSL_CODE_ADDR_W-1:0] host_track_code_addr,
    input  logic [               31:0] host_track_code_wdata,
    output logic                       track_host_code_done,
    output logic [               31:0] track_host_code_rdata,

    input  logic                       acq_track_code_req,
    input  logic [CSL_CODE_ADDR_W-1:0] acq_track_code_addr,
    output logic                       track_acq_code_done,
    output logic [               31:0] track_acq_code_rdata,

    input  logic                            loop_track_update_valid,
    input  logic        [CSL_CHANNEL_W-1:0] loop_track_update_channel,
    input  csl_update_t                     loop_track_update,
    output logic                            track_host_update_missed,

    input logic                                sync_track_align_valid,
    input logic            [CSL_CHANNEL_W-1:0] sync_track_align_channel,
    input csl_align_post_t                     sync_track_align,

    output logic      track_host_dump_valid,
    output csl_dump_t track_host_dump,
    input  logic      host_track_dump_ready,

    output logic       track_host_shape_valid,
    output csl_shape_t track_host_shape,
    input  logic       host_track_shape_pop,

    output logic            track_host_queue_drop_valid,
    output csl_queue_drop_t track_host_queue_drop,

    output logic             track_host_meas_valid,
    output csl_meas_t        track_host_meas,
    output logic      [63:0] track_host_meas_strobe_sample,
    output logic      [31:0] track_host_meas_strobe_index,
    input  logic             host_track_meas_ready
);

  // Stage 1 ends five cycles after the read: the bank read, the commit and
  // arm merge, and three cycles for the update's phase step.
  localparam int unsigned PREP_LATENCY = 5;
  localparam int unsigned PAD_LATENCY = CSL_SLOT_LATENCY - PREP_LATENCY - CSL_NCO_LATENCY -
      CSL_CODEGEN_LATENCY - CSL_CORR_LATENCY;

  // Scheduler
  logic                                       sched_next_valid;
  logic               [    CSL_CHANNEL_W-1:0] sched_next_channel;
  logic                                       sched_slot_valid;
  logic               [    CSL_CHANNEL_W-1:0] sched_slot_channel;
  logic                                       sched_slot_bank;
  logic               [  CSL_BANK_ADDR_W-1:0] sched_slot_addr;
  logic               [    CSL_CHANNEL_W-1:0] sched_commit_channel;
  logic [CSL_COMMIT_READS-1:0][CSL_CHANNEL_W-1:0] sched_commit_read;
  logic               [    CSL_CHANNEL_W-1:0] sched_update_channel;
  logic [CSL_UPDATE_READS-1:0][CSL_CHANNEL_W-1:0] sched_update_read;
  csl_block_t                                 sched_block;
  csl_strobe_t                                sched_strobe;
  logic                                       sched_swept_next_valid;
  logic               [CSL_BLOCK_INDEX_W-1:0] sched_swept_next_index;

  // Lifecycle
  logic                                       life_store_start;
  logic               [    CSL_CHANNEL_W-1:0] life_store_start_channel;
  csl_start_t                                 life_store_start_image;
  logic                                       life_commit_write;
  logic               [    CSL_CHANNEL_W-1:0] life_commit_channel;
  logic               [       CSL_FIELDS-1:0] life_commit_mask;
  csl_commit_fields_t                         life_commit_fields;
  logic                                       life_read_live;
  logic                                       life_read_abort;
  logic                                       life_read_apply;
  csl_ch_state_e                              life_read_state;
  logic               [ CSL_GENERATION_W-1:0] life_read_generation;

  // Banks and files
  csl_ctx_t                                   store_slot_ctx_s1;
  csl_slot_setup_t                            store_slot_setup_s1;
  logic                                       store_start_pending;
  logic               [    CSL_CHANNEL_W-1:0] store_start_channel;
  logic                                       store_start_written;
  logic               [        CSL_BANKS-1:0] store_start_ready;
  logic               [       CSL_FIELDS-1:0] commit_read_mask;
  csl_commit_fields_t                         commit_slot_fields_s1;
  logic               [     CSL_CHANNELS-1:0] commit_life_pending;
  logic               [     CSL_CHANNELS-1:0] commit_restart_pending;
  logic                                       update_read_valid;
  csl_update_t                                update_slot_entry_s1;
  logic                                       align_read_valid;
  csl_align_post_t                            align_slot_entry_s1;

  // Stage 1
  logic                                       prep_life_arm;
  logic                                       prep_update_clear;
  logic                                       prep_align_clear;
  logic               [    CSL_CHANNEL_W-1:0] prep_channel;
  logic                                       prep_status_write;
  logic               [    CSL_CHANNEL_W-1:0] prep_status_channel;
  csl_loop_status_t                           prep_status;
  logic               [CSL_STATUS_BLOCK_W-1:0] prep_status_block;
  logic                                       prep_cfg_write;
  logic               [    CSL_CHANNEL_W-1:0] prep_cfg_channel;
  csl_cfg_words_t                             prep_cfg_words;
  csl_cfg_words_t                             prep_cfg_mask;
  logic                                       integ_cfg_read;
  logic               [    CSL_CHANNEL_W-1:0] integ_cfg_channel;
  csl_cfg_words_t                             store_integ_cfg;

  // Status store
  logic                                       meas_status_read;
  logic               [    CSL_CHANNEL_W-1:0] meas_status_channel;
  csl_loop_status_t                           status_meas;
  logic               [CSL_STATUS_BLOCK_W-1:0] status_meas_block;

  // Slot pipeline
  csl_slot_t                                  prep_pad_slot_s5;
  csl_slot_t                                  pad_nco_slot;
  csl_slot_t                                  nco_codegen_slot;
  csl_slot_t                                  codegen_corr_slot;
  // The writeback takes the context, the setup and the lifecycle fields
  /* verilator lint_off UNUSEDSIGNAL */
  csl_slot_t                                  corr_wb_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       codegen_mem_read;
  logic               [  CSL_CODE_ADDR_W-1:0] codegen_mem_addr;
  logic               [                 31:0] mem_codegen_data;
  logic                                       integ_queue_push;
  csl_dump_t                                  integ_queue_dump;
  csl_shape_t                                 integ_queue_shape;
  logic                                       wb_write;
  logic                                       queue_life_marker_full;
  logic                                       queue_life_apply_hold;
  logic                                       life_queue_abort_armed;

  csl_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_track_block_valid(front_track_block_valid),
      .front_track_block      (front_track_block),
      .front_track_strobe     (front_track_strobe),
      .sched_next_valid       (sched_next_valid),
      .sched_next_channel     (sched_next_channel),
      .sched_slot_valid       (sched_slot_valid),
      .sched_slot_channel     (sched_slot_channel),
      .sched_slot_bank        (sched_slot_bank),
      .sched_slot_addr        (sched_slot_addr),
      .sched_commit_channel   (sched_commit_channel),
      .sched_commit_read      (sched_commit_read),
      .sched_update_channel   (sched_update_channel),
      .sched_update_read      (sched_update_read),
      .sched_block            (sched_block),
      .sched_strobe           (sched_strobe),
      .sched_swept_next_valid (sched_swept_next_valid),
      .sched_swept_next_index (sched_swept_next_index)
  );

  csl_lifecycle u_lifecycle (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_track_cmd_valid     (host_track_cmd_valid),
      .host_track_cmd           (host_track_cmd),
      .track_host_cmd_done      (track_host_cmd_done),
      .track_host_cmd_result    (track_host_cmd_result),
      .acq_track_cmd_valid      (acq_track_cmd_valid),
      .acq_track_cmd            (acq_track_cmd),
      .track_acq_cmd_done       (track_acq_cmd_done),
      .track_acq_cmd_result     (track_acq_cmd_result),
      .sched_swept_next_valid   (sched_swept_next_valid),
      .sched_swept_next_index   (sched_swept_next_index),
      .life_store_start         (life_store_start),
      .life_store_start_channel (life_store_start_channel),
      .life_store_start_image   (life_store_start_image),
      .store_start_pending      (store_start_pending),
      .store_start_channel      (store_start_channel),
      .store_start_written      (store_start_written),
      .store_start_ready        (store_start_ready),
      .life_commit_write        (life_commit_write),
      .life_commit_channel      (life_commit_channel),
      .life_commit_mask         (life_commit_mask),
      .life_commit_fields       (life_commit_fields),
      .commit_life_pending      (commit_life_pending),
      .queue_life_marker_full   (queue_life_marker_full),
      .queue_life_apply_hold    (queue_life_apply_hold),
      .life_queue_abort_armed   (life_queue_abort_armed),
      .sched_next_valid         (sched_next_valid),
      .sched_next_channel       (sched_next_channel),
      .sched_slot_valid         (sched_slot_valid),
      .sched_slot_channel       (sched_slot_channel),
      .life_read_live           (life_read_live),
      .life_read_abort          (life_read_abort),
      .life_read_apply          (life_read_apply),
      .life_read_state          (life_read_state),
      .life_read_generation     (life_read_generation),
      .prep_life_arm            (prep_life_arm),
      .prep_life_channel        (prep_channel),
      .wb_life_valid            (wb_write),
      .wb_life_channel          (corr_wb_slot.channel),
      .wb_life_state            (corr_wb_slot.state),
      .wb_life_epoch            (corr_wb_slot.nco.epoch_valid),
      .wb_life_closed           (corr_wb_slot.interval_closed),
      .wb_life_boundary         (corr_wb_slot.ctx.boundary_seen),
      .host_track_status_channel(host_track_status_channel),
      .track_host_status        (track_host_status)
  );

  csl_ctx_store u_ctx_store (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .life_store_read         (life_read_live),
      .sched_store_bank        (sched_slot_bank),
      .sched_store_addr        (sched_slot_addr),
      .store_slot_ctx_s1       (store_slot_ctx_s1),
      .store_slot_setup_s1     (store_slot_setup_s1),
      .wb_store_write          (wb_write),
      .wb_store_setup_write    (corr_wb_slot.commit_apply),
      .wb_store_channel        (corr_wb_slot.channel),
      .wb_store_ctx            (corr_wb_slot.ctx),
      .wb_store_setup          (corr_wb_slot.setup),
      .prep_cfg_write          (prep_cfg_write),
      .prep_cfg_channel        (prep_cfg_channel),
      .prep_cfg_words          (prep_cfg_words),
      .prep_cfg_mask           (prep_cfg_mask),
      .integ_cfg_read          (integ_cfg_read),
      .integ_cfg_channel       (integ_cfg_channel),
      .store_integ_cfg         (store_integ_cfg),
      .life_store_start        (life_store_start),
      .life_store_start_channel(life_store_start_channel),
      .life_store_start_image  (life_store_start_image),
      .store_start_pending     (store_start_pending),
      .store_start_channel     (store_start_channel),
      .store_start_written     (store_start_written),
      .store_start_ready       (store_start_ready),
      .host_track_ctx_req      (host_track_ctx_req),
      .host_track_ctx_channel  (host_track_ctx_channel),
      .track_host_ctx_done     (track_host_ctx_done),
      .track_host_ctx          (track_host_ctx)
  );

  csl_commit_file u_commit_file (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .life_commit_write       (life_commit_write),
      .life_commit_channel     (life_commit_channel),
      .life_commit_mask        (life_commit_mask),
      .life_commit_fields      (life_commit_fields),
      .life_store_start        (life_store_start),
      .life_store_start_channel(life_store_start_channel),
      .sched_slot_valid        (sched_slot_valid),
      .sched_slot_channel      (sched_commit_channel),
      .sched_read_channel      (sched_commit_read),
      .life_read_apply         (life_read_apply),
      .life_read_abort         (life_read_abort),
      .commit_read_mask        (commit_read_mask),
      .commit_slot_fields_s1   (commit_slot_fields_s1),
      .commit_life_pending     (commit_life_pending),
      .commit_restart_pending  (commit_restart_pending)
  );

  csl_update_file u_update_file (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .loop_track_update_valid  (loop_track_update_valid),
      .loop_track_update_channel(loop_track_update_channel),
      .loop_track_update        (loop_track_update),
      .sync_track_align_valid   (sync_track_align_valid),
      .sync_track_align_channel (sync_track_align_channel),
      .sync_track_align         (sync_track_align),
      .life_store_start         (life_store_start),
      .life_store_start_channel (life_store_start_channel),
      .sched_slot_valid         (sched_slot_valid),
      .sched_slot_channel       (sched_update_channel),
      .sched_read_channel       (sched_update_read),
      .life_read_abort          (life_read_abort),
      .life_read_apply          (life_read_apply),
      .commit_read_mask         (commit_read_mask),
      .commit_restart_pending   (commit_restart_pending),
      .update_read_valid        (update_read_valid),
      .update_slot_entry_s1     (update_slot_entry_s1),
      .align_read_valid         (align_read_valid),
      .align_slot_entry_s1      (align_slot_entry_s1),
      .prep_update_clear        (prep_update_clear),
      .prep_align_clear         (prep_align_clear),
      .prep_update_channel      (prep_channel)
  );

  csl_slot_prep u_slot_prep (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_slot_valid        (sched_slot_valid),
      .sched_slot_channel      (sched_slot_channel),
      .sched_block             (sched_block),
      .sched_strobe            (sched_strobe),
      .life_read_live          (life_read_live),
      .life_read_abort         (life_read_abort),
      .life_read_apply         (life_read_apply),
      .life_read_state         (life_read_state),
      .life_read_generation    (life_read_generation),
      .commit_read_mask        (commit_read_mask),
      .update_read_valid       (update_read_valid),
      .align_read_valid        (align_read_valid),
      .store_slot_ctx_s1       (store_slot_ctx_s1),
      .store_slot_setup_s1     (store_slot_setup_s1),
      .commit_slot_fields_s1   (commit_slot_fields_s1),
      .update_slot_entry_s1    (update_slot_entry_s1),
      .align_slot_entry_s1     (align_slot_entry_s1),
      .prep_life_arm           (prep_life_arm),
      .prep_update_clear       (prep_update_clear),
      .prep_align_clear        (prep_align_clear),
      .prep_channel            (prep_channel),
      .track_host_update_missed(track_host_update_missed),
      .prep_status_write       (prep_status_write),
      .prep_status_channel     (prep_status_channel),
      .prep_status             (prep_status),
      .prep_status_block       (prep_status_block),
      .prep_cfg_write          (prep_cfg_write),
      .prep_cfg_channel        (prep_cfg_channel),
      .prep_cfg_words          (prep_cfg_words),
      .prep_cfg_mask           (prep_cfg_mask),
      .prep_pad_slot_s5        (prep_pad_slot_s5)
  );

  csl_status_store u_status_store (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .prep_status_write       (prep_status_write),
      .prep_status_channel     (prep_status_channel),
      .prep_status             (prep_status),
      .prep_status_block       (prep_status_block),
      .life_store_start        (life_store_start),
      .life_store_start_channel(life_store_start_channel),
      .meas_status_read        (meas_status_read),
      .meas_status_channel     (meas_status_channel),
      .status_meas             (status_meas),
      .status_meas_block       (status_meas_block),
      .host_track_loop_channel (host_track_loop_channel),
      .track_host_loop_status  (track_host_loop_status)
  );

  // Padding sits ahead of the NCO, where the NCO and replica fields are still
  // constant and synthesis drops them from the delay flops.
  csl_slot_delay #(
      .DEPTH(PAD_LATENCY)
  ) u_pad (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_in (prep_pad_slot_s5),
      .slot_out(pad_nco_slot)
  );

  csl_nco_stage u_nco (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_in (pad_nco_slot),
      .slot_out(nco_codegen_slot)
  );

  csl_codegen_stage u_codegen (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_in         (nco_codegen_slot),
      .slot_out        (codegen_corr_slot),
      .codegen_mem_read(codegen_mem_read),
      .codegen_mem_addr(codegen_mem_addr),
      .mem_codegen_data(mem_codegen_data)
  );

  csl_corr_integ u_corr (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_in         (codegen_corr_slot),
      .slot_out        (corr_wb_slot),
      .integ_cfg_read   (integ_cfg_read),
      .integ_cfg_channel(integ_cfg_channel),
      .store_integ_cfg  (store_integ_cfg),
      .integ_queue_push(integ_queue_push),
      .integ_queue_dump(integ_queue_dump),
      .integ_queue_shape(integ_queue_shape)
  );

  // Writeback
  assign wb_write = corr_wb_slot.valid && corr_wb_slot.active;

  csl_code_mem u_code_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .codegen_mem_read(codegen_mem_read),
      .codegen_mem_addr(codegen_mem_addr),
      .mem_codegen_data(mem_codegen_data),
      .acq_mem_req     (acq_track_code_req),
      .acq_mem_addr    (acq_track_code_addr),
      .mem_acq_done    (track_acq_code_done),
      .mem_acq_rdata   (track_acq_code_rdata),
      .host_mem_req    (host_track_code_req),
      .host_mem_write  (host_track_code_write),
      .host_mem_addr   (host_track_code_addr),
      .host_mem_wdata  (host_track_code_wdata),
      .mem_host_done   (track_host_code_done),
      .mem_host_rdata  (track_host_code_rdata)
  );

  csl_dump_queue u_dump_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .integ_queue_push(integ_queue_push),
      .integ_queue_dump(integ_queue_dump),
      .integ_queue_shape(integ_queue_shape),
      .queue_host_valid(track_host_dump_valid),
      .queue_host_dump (track_host_dump),
      .host_queue_ready(host_track_dump_ready),
      .queue_host_shape_valid(track_host_shape_valid),
      .queue_host_shape      (track_host_shape),
      .host_queue_shape_pop  (host_track_shape_pop),
      .life_queue_start           (life_store_start),
      .life_queue_apply           (life_read_apply),
      .life_queue_abort_armed     (life_queue_abort_armed),
      .queue_life_marker_full     (queue_life_marker_full),
      .queue_life_apply_hold      (queue_life_apply_hold),
      .track_host_queue_drop_valid(track_host_queue_drop_valid),
      .track_host_queue_drop      (track_host_queue_drop)
  );

  csl_meas_buffer u_meas_buffer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slot_in                  (nco_codegen_slot),
      .meas_status_read         (meas_status_read),
      .meas_status_channel      (meas_status_channel),
      .status_meas              (status_meas),
      .status_meas_block        (status_meas_block),
      .buffer_host_valid        (track_host_meas_valid),
      .buffer_host_meas         (track_host_meas),
      .buffer_host_strobe_sample(track_host_meas_strobe_sample),
      .buffer_host_strobe_index (track_host_meas_strobe_index),
      .host_buffer_ready        (host_track_meas_ready)
  );

endmodule
