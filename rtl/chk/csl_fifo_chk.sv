// Assertions on csl_fifo, bound to every instance
module csl_fifo_chk #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       full
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Push side
  full_refuses_push :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push_ready);

  full_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)));

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  count_tracks_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push_valid && push_ready
  )) - COUNT_W'($past(
      pop_valid && pop_ready
  )));

  // Pop side
  empty_shows_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop_valid);

  head_shows_soon :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> ##[0:2] pop_valid);

  head_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && pop_data == $past(
      pop_data
  ));

endmodule

bind csl_fifo csl_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_csl_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .full      (full)
);
