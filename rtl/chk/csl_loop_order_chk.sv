// Order checks on the loop unit's dumps and markers
module csl_loop_order_chk
  import csl_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           sync_loop_valid,
    input csl_dump_t      sync_loop_dump,
    input logic           loop_sync_ready,
    input logic           loop_host_valid,
    input csl_dump_t      loop_host_dump,
    input csl_loop_res_t  loop_host_res,
    input logic           host_loop_ready,
    input logic           loop_track_update_valid,
    // Only the sync flags are read from these
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_sync_info_t sync_loop_info,
    input csl_update_t    loop_track_update
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic             intake;
  logic             leave;
  logic             held;
  csl_dump_t        held_dump;
  logic      [15:0] held_flags;
  logic      [15:0] sync_mask;

  assign intake = sync_loop_valid && loop_sync_ready;
  assign leave  = loop_host_valid && host_loop_ready;

  always_comb begin
    sync_mask                     = '0;
    sync_mask[CSL_FLAG_BIT_SYNC]  = 1'b1;
    sync_mask[CSL_FLAG_SEC_SYNC]  = 1'b1;
    sync_mask[CSL_FLAG_SYNC_FAIL] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (intake) begin
      held <= 1'b1;
    end else if (leave) begin
      held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (intake) begin
      held_dump                      <= sync_loop_dump;
      held_flags                     <= '0;
      held_flags[CSL_FLAG_BIT_SYNC]  <= sync_loop_info.bit_sync;
      held_flags[CSL_FLAG_SEC_SYNC]  <= sync_loop_info.sec_sync;
      held_flags[CSL_FLAG_SYNC_FAIL] <= sync_loop_info.sync_fail;
    end
  end

  // One entry at a time, passed on once and unchanged
  takes_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) intake |-> !held);

  passes_what_it_took :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_host_valid |-> held && loop_host_dump == held_dump);

  // The sync info reaches the host and tracking only as status flags. A
  // record with a zero result belongs to a marker or an unprocessed dump.
  markers_have_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_host_valid && (held_dump.start_marker || held_dump.apply_marker)
      |-> loop_host_res == '0);

  record_keeps_sync_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_host_valid && loop_host_res != '0
      |-> (loop_host_res.flags & sync_mask) == held_flags);

  update_keeps_sync_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_track_update_valid
      |-> held && (loop_track_update.status.flags & sync_mask) == held_flags);

endmodule

bind csl_loop csl_loop_order_chk u_csl_loop_order_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sync_loop_valid        (sync_loop_valid),
    .sync_loop_dump         (sync_loop_dump),
    .sync_loop_info         (sync_loop_info),
    .loop_sync_ready        (loop_sync_ready),
    .loop_host_valid        (loop_host_valid),
    .loop_host_dump         (loop_host_dump),
    .loop_host_res          (loop_host_res),
    .host_loop_ready        (host_loop_ready),
    .loop_track_update_valid(loop_track_update_valid),
    .loop_track_update      (loop_track_update)
);
