// Record accounting of the ring writer: every dump and measurement is
// queued, issued or dropped exactly once
module csl_ring_writer_fv (
    input logic       clk,
    input logic       rst_n,
    input logic       dump_arrive,
    input logic       dump_push_valid,
    input logic       dump_push_ready,
    input logic       dump_arrive_drop,
    input logic       dump_pop_valid,
    input logic       dump_pop_ready,
    input logic       dump_flush_drop,
    input logic       meas_take,
    input logic       meas_drop,
    input logic       track_host_meas_valid,
    input logic [1:0] writer_ring_issue
);

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // The tracking path holds a measurement until it is taken
  logic meas_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) meas_held <= 1'b0;
    else meas_held <= track_host_meas_valid && !meas_take;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n && meas_held) assume (track_host_meas_valid);
  end

  always_comb begin
    if (rst_n) begin
      a_dump_queued_or_dropped : assert (!dump_arrive ||
                                         ((dump_push_valid && dump_push_ready) != dump_arrive_drop));
      a_dump_drop_on_arrival : assert (!dump_arrive_drop || dump_arrive);
      a_dump_pop_once : assert (dump_pop_ready == (writer_ring_issue[0] || dump_flush_drop) &&
                                !(writer_ring_issue[0] && dump_flush_drop));
      a_dump_issue_has_record : assert (!writer_ring_issue[0] || dump_pop_valid);
      a_meas_once : assert (!meas_take ||
                            (track_host_meas_valid && (writer_ring_issue[1] != meas_drop)));
    end
  end

endmodule
