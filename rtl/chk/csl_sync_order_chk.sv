// Order and progress checks on the dump side's entries
module csl_sync_order_chk
  import csl_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         take_s0,
    input csl_dump_t                    track_sync_dump,
    input logic                         sync_loop_valid,
    input csl_dump_t                    sync_loop_dump,
    input logic                         loop_sync_ready,
    input logic      [             6:1] valid_stage,
    input logic      [             3:0] buffer_count,
    input logic      [             3:0] info_count
);

  localparam int unsigned SHADOW_DEPTH = 16;

  // Copy of every dump taken, in order
  csl_dump_t       shadow      [SHADOW_DEPTH];
  logic      [3:0] shadow_head;
  logic      [3:0] shadow_tail;
  logic      [3:0] output_gap;
  logic            leave;

  assign leave = sync_loop_valid && loop_sync_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head <= '0;
      shadow_tail <= '0;
      output_gap  <= '0;
    end else begin
      if (take_s0) shadow_tail <= shadow_tail + 4'd1;
      if (leave) shadow_head <= shadow_head + 4'd1;
      output_gap <= (buffer_count != '0 && loop_sync_ready && !sync_loop_valid) ?
          output_gap + 4'd1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_s0) shadow[shadow_tail] <= track_sync_dump;
  end

  // Each dump leaves once, unchanged, in the order taken
  leaves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_loop_valid |-> shadow_head != shadow_tail && sync_loop_dump == shadow[shadow_head]);

  info_paired_with_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_count == info_count + 4'($countones(valid_stage)));

  // The sync info of an entry is ready within seven cycles
  output_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) output_gap <= 4'd7);

endmodule

bind csl_sync csl_sync_order_chk u_csl_sync_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .take_s0        (take_s0),
    .track_sync_dump(track_sync_dump),
    .sync_loop_valid(sync_loop_valid),
    .sync_loop_dump (sync_loop_dump),
    .loop_sync_ready(loop_sync_ready),
    .valid_stage    (valid_stage),
    .buffer_count   (buffer_count),
    .info_count     (info_count)
);
