// Order checks on the loop unit's dumps and markers
module csl_loop_order_chk
  import csl_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           sync_loop_valid,
    input csl_dump_t      sync_loop_dump,
    input csl_sync_info_t sync_loop_info,
    input logic           loop_sync_ready,
    input logic           loop_host_valid,
    input csl_dump_t      loop_host_dump,
    input csl_sync_info_t loop_host_sync,
    input logic           host_loop_ready
);

  logic           intake;
  logic           leave;
  logic           held;
  csl_dump_t      held_dump;
  csl_sync_info_t held_info;

  assign intake = sync_loop_valid && loop_sync_ready;
  assign leave  = loop_host_valid && host_loop_ready;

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
      held_dump <= sync_loop_dump;
      held_info <= sync_loop_info;
    end
  end

  // One entry at a time, passed on once and unchanged
  takes_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) intake |-> !held);

  passes_what_it_took :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_host_valid |-> held && loop_host_dump == held_dump && loop_host_sync == held_info);

endmodule

bind csl_loop csl_loop_order_chk u_csl_loop_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sync_loop_valid(sync_loop_valid),
    .sync_loop_dump (sync_loop_dump),
    .sync_loop_info (sync_loop_info),
    .loop_sync_ready(loop_sync_ready),
    .loop_host_valid(loop_host_valid),
    .loop_host_dump (loop_host_dump),
    .loop_host_sync (loop_host_sync),
    .host_loop_ready(host_loop_ready)
);
