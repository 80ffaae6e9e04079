// Entry accounting of the dump side: every dump taken from the queue leaves
// once, with its own sync info, in the order taken
module csl_sync_fv (
    input logic       clk,
    input logic       rst_n,
    input logic       track_sync_valid,
    input logic       sync_track_ready,
    input logic       sync_loop_valid,
    input logic       loop_sync_ready,
    input logic       take_s0,
    input logic [6:1] valid_stage,
    input logic [3:0] buffer_count,
    input logic [3:0] info_count,
    input logic       dump_push_ready,
    input logic       info_push_ready,
    input logic       dump_pop_valid
);

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // The queue holds its head until taken
  logic offer_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= track_sync_valid && !sync_track_ready;
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n && offer_held) assume (track_sync_valid);
`ifdef CONSUMER_READY
    assume (loop_sync_ready);
`endif
  end

  // Waits counted for the progress bounds
  logic [3:0] offer_wait;
  logic [3:0] output_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait <= '0;
      output_gap <= '0;
    end else begin
      offer_wait <= (track_sync_valid && !sync_track_ready) ? offer_wait + 4'd1 : '0;
      output_gap <= (buffer_count != '0 && !(sync_loop_valid && loop_sync_ready)) ?
          output_gap + 4'd1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_take_has_room : assert (!take_s0 || dump_push_ready);
      a_info_has_room : assert (!valid_stage[6] || info_push_ready);
      a_paired : assert (buffer_count == info_count + 4'($countones(valid_stage)));
      a_dump_with_info : assert (!sync_loop_valid || dump_pop_valid);
`ifdef CONSUMER_READY
      a_offer_bound : assert (offer_wait <= 4'd6);
      a_output_bound : assert (output_gap <= 4'd7);
`endif
    end
  end

endmodule
