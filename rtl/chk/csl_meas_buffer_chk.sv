// Assertions on the measurement buffer
module csl_meas_buffer_chk
  import csl_pkg::*;
#(
    parameter int unsigned COUNT_W = 7
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               write_entry,
    input logic      [     CSL_CHANNEL_W-1:0] channel_entry,
    input logic      [           COUNT_W-1:0] fill_count,
    input logic      [           COUNT_W-1:0] pop_count,
    input logic                               drained,
    input logic                               buffer_host_valid,
    input csl_meas_t                          buffer_host_meas,
    input logic      [CSL_SAMPLE_COUNT_W-1:0] buffer_host_strobe_sample,
    input logic      [         CSL_SEQ_W-1:0] buffer_host_strobe_index,
    input logic                               host_buffer_ready
);

  // Writes come in channel order and one strobe at a time
  write_in_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_entry |-> COUNT_W'(channel_entry) == fill_count);

  write_only_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_entry |-> fill_count < COUNT_W'(CSL_CHANNELS) && !drained);

  // Reads come out in channel order
  read_in_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_host_valid |-> COUNT_W'(buffer_host_meas.channel) == pop_count);

  read_only_what_was_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_host_valid |-> pop_count < fill_count);

  // Host handshake
  head_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_host_valid && !host_buffer_ready
      |=> buffer_host_valid && buffer_host_meas == $past(
      buffer_host_meas
  ));

  strobe_held_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_host_valid && pop_count != '0
      |-> $stable(
      buffer_host_strobe_sample
  ) && $stable(
      buffer_host_strobe_index
  ));

endmodule

bind csl_meas_buffer csl_meas_buffer_chk #(
    .COUNT_W(COUNT_W)
) u_csl_meas_buffer_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .write_entry              (write_s6),
    .channel_entry            (entry_s6.channel),
    .fill_count               (fill_count),
    .pop_count                (pop_count),
    .drained                  (drained),
    .buffer_host_valid        (buffer_host_valid),
    .buffer_host_meas         (buffer_host_meas),
    .buffer_host_strobe_sample(buffer_host_strobe_sample),
    .buffer_host_strobe_index (buffer_host_strobe_index),
    .host_buffer_ready        (host_buffer_ready)
);
