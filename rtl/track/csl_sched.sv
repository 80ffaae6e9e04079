// Sweep scheduler: one slot read per cycle for 96 cycles after each block.
// A block_valid pulse latches the block and strobe and starts the sweep in the
// next cycle. Channel c is read in sweep cycle c from bank c mod 2 at word c/2.
module csl_sched
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        front_track_block_valid,
    input csl_block_t  front_track_block,
    input csl_strobe_t front_track_strobe,

    output logic                                sched_next_valid,
    output logic        [    CSL_CHANNEL_W-1:0] sched_next_channel,
    output logic                                sched_slot_valid,
    output logic        [    CSL_CHANNEL_W-1:0] sched_slot_channel,
    output logic                                sched_slot_bank,
    output logic        [  CSL_BANK_ADDR_W-1:0] sched_slot_addr,
    output csl_block_t                          sched_block,
    output csl_strobe_t                         sched_strobe,
    output logic                                sched_swept_valid,
    output logic        [CSL_BLOCK_INDEX_W-1:0] sched_swept_index
);

  localparam logic [CSL_CHANNEL_W-1:0] LAST_CHANNEL = CSL_CHANNEL_W'(CSL_CHANNELS - 1);

  logic                     sweep_active;
  logic [CSL_CHANNEL_W-1:0] sweep_channel;
  logic [CSL_CHANNEL_W-1:0] sweep_following;
  logic                     sweep_last;

  // Sweep counter, with the following channel kept in its own flops so the
  // decisions taken a cycle ahead start from a flop, not an incrementer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active    <= 1'b0;
      sweep_channel   <= '0;
      sweep_following <= '0;
      sweep_last      <= 1'b0;
    end else if (front_track_block_valid) begin
      sweep_active    <= 1'b1;
      sweep_channel   <= '0;
      sweep_following <= CSL_CHANNEL_W'(1);
      sweep_last      <= 1'b0;
    end else if (sweep_active) begin
      sweep_active    <= !sweep_last;
      sweep_channel   <= sweep_following;
      sweep_following <= sweep_following + 1'b1;
      sweep_last      <= sweep_following == LAST_CHANNEL;
    end
  end

  // Block of the sweep and the last sweep started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_swept_valid <= 1'b0;
      sched_swept_index <= '0;
    end else if (front_track_block_valid) begin
      sched_swept_valid <= 1'b1;
      sched_swept_index <= front_track_block.index;
    end
  end

  // Block samples and strobe are data, not control, so they carry no reset
  always_ff @(posedge clk) begin
    if (front_track_block_valid) begin
      sched_block  <= front_track_block;
      sched_strobe <= front_track_strobe;
    end
  end

  // Slot of the next cycle, for decisions taken a cycle ahead
  assign sched_next_valid = front_track_block_valid || (sweep_active && !sweep_last);
  assign sched_next_channel = front_track_block_valid ? '0 : sweep_following;

  assign sched_slot_valid = sweep_active;
  assign sched_slot_channel = sweep_channel;
  assign sched_slot_bank = sweep_channel[0];
  assign sched_slot_addr = sweep_channel[CSL_BANK_ADDR_W:1];

endmodule
