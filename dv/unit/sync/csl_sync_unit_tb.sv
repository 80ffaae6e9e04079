// Flat ports around csl_sync and the pending update file for the C++ testbench
module csl_sync_unit_tb
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                          in_valid,
    input  logic                          in_start_marker,
    input  logic                          in_apply_marker,
    input  logic                          in_gap,
    input  logic [     CSL_CHANNEL_W-1:0] in_channel,
    input  logic [  CSL_GENERATION_W-1:0] in_generation,
    input  logic                          in_last,
    input  logic                          in_first,
    input  logic                          in_aligned,
    input  logic [                   1:0] in_align,
    input  logic [CSL_SAMPLE_COUNT_W-1:0] in_boundary,
    input  logic                          in_negative_p,
    input  logic                          in_negative_dp,
    input  logic [       CSL_SEC_MAX-1:0] in_sec_code,
    input  logic [     CSL_SEC_LEN_W-1:0] in_sec_len,
    input  logic [   CSL_SEC_INDEX_W-1:0] in_sec_index,
    input  logic [    CSL_SYNC_CFG_W-1:0] in_marker_cfg,
    input  logic [        CSL_FIELDS-1:0] in_marker_mask,
    output logic                          in_ready,

    output logic                          out_valid,
    output logic [     CSL_CHANNEL_W-1:0] out_channel,
    output logic [CSL_SAMPLE_COUNT_W-1:0] out_boundary,
    output logic                          out_marker,
    output logic [                   5:0] out_info,
    input  logic                          out_ready,

    output logic                         post_valid,
    output logic [    CSL_CHANNEL_W-1:0] post_channel,
    output logic [CSL_BLOCK_INDEX_W-1:0] post_target,
    output logic [ CSL_GENERATION_W-1:0] post_generation,
    output logic                         post_sec_valid,
    output logic [  CSL_SEC_INDEX_W-1:0] post_sec_index,
    output logic                         post_align_version,

    input  logic                         start_valid,
    input  logic [    CSL_CHANNEL_W-1:0] start_channel,
    input  logic                         slot_valid,
    input  logic [    CSL_CHANNEL_W-1:0] slot_channel,
    input  logic                         slot_apply,
    input  logic [       CSL_FIELDS-1:0] slot_mask,
    input  logic                         slot_clear,
    input  logic [    CSL_CHANNEL_W-1:0] slot_clear_channel,
    output logic                         slot_align_valid,
    output logic [CSL_BLOCK_INDEX_W-1:0] slot_align_target,
    output logic [ CSL_GENERATION_W-1:0] slot_align_generation,
    output logic                         slot_align_version,

    input  logic        win_valid,
    input  logic        win_write,
    input  logic [ 9:0] win_addr,
    input  logic [31:0] win_wdata,
    output logic        win_done,
    output logic [31:0] win_rdata,
    output logic        event_pulse
);

  csl_dump_t       dump;
  csl_marker_t     marker;
  csl_dump_t       loop_dump;
  csl_sync_info_t  loop_info;
  csl_align_post_t post;
  csl_win_req_t    win_req;
  csl_win_rsp_t    win_rsp;

  always_comb begin
    marker            = '0;
    marker.sync_cfg   = in_marker_cfg;
    marker.mask       = in_marker_mask;

    dump              = '0;
    dump.start_marker = in_start_marker;
    dump.apply_marker = in_apply_marker;
    dump.gap          = in_gap;
    dump.channel      = in_channel;
    dump.generation   = in_generation;
    dump.last         = in_last;
    dump.first        = in_first;
    dump.aligned      = in_aligned;
    dump.align        = csl_align_e'(in_align);
    dump.boundary     = in_boundary;
    dump.sec_code     = in_sec_code;
    dump.sec_len      = in_sec_len;
    dump.sec_index    = in_sec_index;
    if (in_start_marker || in_apply_marker) begin
      dump.sums = $bits(dump.sums)'(marker);
    end else begin
      dump.sums[CSL_CORR_PROMPT].i = in_negative_p ? -CSL_ACC_W'(200) : CSL_ACC_W'(200);
      dump.sums[CSL_CORR_DATA].i   = in_negative_dp ? -CSL_ACC_W'(150) : CSL_ACC_W'(150);
    end

    win_req       = '0;
    win_req.write = win_write;
    win_req.addr  = win_addr;
    win_req.wdata = win_wdata;
  end

  csl_sync u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_sync_valid        (in_valid),
      .track_sync_dump         (dump),
      .sync_track_ready        (in_ready),
      .sync_loop_valid         (out_valid),
      .sync_loop_dump          (loop_dump),
      .sync_loop_info          (loop_info),
      .loop_sync_ready         (out_ready),
      .sync_track_align_valid  (post_valid),
      .sync_track_align_channel(post_channel),
      .sync_track_align        (post),
      .host_sync_win_valid     (win_valid),
      .host_sync_win_req       (win_req),
      .sync_host_win_done      (win_done),
      .sync_host_win_rsp       (win_rsp),
      .sync_host_event         (event_pulse)
  );

  assign out_channel = loop_dump.channel;
  assign out_boundary = loop_dump.boundary;
  assign out_marker = loop_dump.start_marker || loop_dump.apply_marker;
  assign out_info = {
    loop_info.bit_sync,
    loop_info.sec_sync,
    loop_info.sync_fail,
    loop_info.sync_event,
    loop_info.align.valid,
    loop_info.align.sec_valid
  };
  assign post_target = post.target_block;
  assign post_generation = post.generation;
  assign post_sec_valid = post.align.sec_valid;
  assign post_sec_index = post.align.sec_index;
  assign post_align_version = post.align_version;
  assign win_rdata = win_rsp.rdata;

  // The dump side's posts go into the real update file, whose slot reads the
  // testbench drives. The loop update side stays idle.
  csl_align_post_t slot_entry;
  csl_update_t     update_entry;
  logic            update_valid;

  // Only the slot channel's bit of the commit file's restart flags is read
  logic slot_restart;
  assign slot_restart = slot_mask[CSL_FIELD_INTERVAL] || slot_mask[CSL_FIELD_SYNC];

  csl_update_file u_update_file (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .loop_track_update_valid  (1'b0),
      .loop_track_update_channel('0),
      .loop_track_update        ('0),
      .sync_track_align_valid   (post_valid),
      .sync_track_align_channel (post_channel),
      .sync_track_align         (post),
      .life_store_start         (start_valid),
      .life_store_start_channel (start_channel),
      .sched_slot_valid         (slot_valid),
      .sched_slot_channel       (slot_channel),
      .sched_read_channel       ({CSL_UPDATE_READS{slot_channel}}),
      .life_read_abort          (1'b0),
      .life_read_apply          (slot_apply),
      .commit_read_mask         (slot_mask),
      .commit_restart_pending   ({CSL_CHANNELS{slot_restart}}),
      .update_read_valid        (update_valid),
      .update_slot_entry_s1     (update_entry),
      .align_read_valid         (slot_align_valid),
      .align_slot_entry_s1      (slot_entry),
      .prep_update_clear        (1'b0),
      .prep_align_clear         (slot_clear),
      .prep_update_channel      (slot_clear_channel)
  );

  assign slot_align_target     = slot_entry.target_block;
  assign slot_align_generation = slot_entry.generation;
  assign slot_align_version    = slot_entry.align_version;

endmodule
