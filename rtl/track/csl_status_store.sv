// Loop status of every channel, in effect from its update's target block.
// Stage 1 writes the status of a merged update and a start clears it. The
// measurement copy keeps the whole status and the low target block bits, the
// host copy only C/N0 and flags, and a reset flop per channel makes a channel
// read zero until its first status after a start.
module csl_status_store
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write from stage 1
    input logic                                     prep_status_write,
    input logic             [    CSL_CHANNEL_W-1:0] prep_status_channel,
    input csl_loop_status_t                         prep_status,
    input logic             [CSL_STATUS_BLOCK_W-1:0] prep_status_block,

    // Clear by start
    input logic                     life_store_start,
    input logic [CSL_CHANNEL_W-1:0] life_store_start_channel,

    // Measurement read, data in the next cycle
    input  logic                                      meas_status_read,
    input  logic             [     CSL_CHANNEL_W-1:0] meas_status_channel,
    output csl_loop_status_t                          status_meas,
    output logic             [CSL_STATUS_BLOCK_W-1:0] status_meas_block,

    // Host read, data in the next cycle
    input  logic [CSL_CHANNEL_W-1:0] host_track_loop_channel,
    output logic [             31:0] track_host_loop_status
);

  localparam int unsigned MEAS_W = $bits(csl_loop_status_t) + CSL_STATUS_BLOCK_W;

  logic [CSL_CHANNELS-1:0] known;
  logic                    meas_known;
  logic                    host_known;
  logic [      MEAS_W-1:0] meas_rdata;
  logic [            31:0] host_rdata;

  // A channel number past 95 reads as unknown
  function automatic logic known_at(logic [CSL_CHANNEL_W-1:0] channel);
    return (channel < CSL_CHANNEL_W'(CSL_CHANNELS)) && known[channel];
  endfunction

  // Known flags, a start wins over a write in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (life_store_start && (life_store_start_channel == CSL_CHANNEL_W'(channel))) begin
          known[channel] <= 1'b0;
        end else if (prep_status_write && (prep_status_channel == CSL_CHANNEL_W'(channel))) begin
          known[channel] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_known <= 1'b0;
      host_known <= 1'b0;
    end else begin
      if (meas_status_read) meas_known <= known_at(meas_status_channel);
      host_known <= known_at(host_track_loop_channel);
    end
  end

  // Copies
  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(MEAS_W)
  ) u_meas (
      .clk       (clk),
      .write     (prep_status_write),
      .write_addr(prep_status_channel),
      .wdata     ({prep_status_block, prep_status}),
      .read      (meas_status_read),
      .read_addr (meas_status_channel),
      .rdata     (meas_rdata)
  );

  csl_rf_1r1w #(
      .WORDS    (CSL_CHANNELS),
      .WIDTH    (32),
      .USE_MACRO(1'b1)
  ) u_host (
      .clk       (clk),
      .write     (prep_status_write),
      .write_addr(prep_status_channel),
      .wdata     ({prep_status.flags, prep_status.cn0}),
      .read      (1'b1),
      .read_addr (host_track_loop_channel),
      .rdata     (host_rdata)
  );

  assign {status_meas_block, status_meas} = meas_known ? meas_rdata : '0;
  assign track_host_loop_status = host_known ? host_rdata : '0;

endmodule
