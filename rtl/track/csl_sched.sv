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

    output logic                                                   sched_next_valid,
    output logic        [    CSL_CHANNEL_W-1:0]                    sched_next_channel,
    output logic                                                   sched_slot_valid,
    output logic        [    CSL_CHANNEL_W-1:0]                    sched_slot_channel,
    output logic                                                   sched_slot_bank,
    output logic        [  CSL_BANK_ADDR_W-1:0]                    sched_slot_addr,
    output logic        [    CSL_CHANNEL_W-1:0]                    sched_commit_channel,
    output logic        [ CSL_COMMIT_READS-1:0][CSL_CHANNEL_W-1:0] sched_commit_read,
    output logic        [    CSL_CHANNEL_W-1:0]                    sched_update_channel,
    output logic        [ CSL_UPDATE_READS-1:0][CSL_CHANNEL_W-1:0] sched_update_read,
    output csl_block_t                                             sched_block,
    output csl_strobe_t                                            sched_strobe,
    output logic                                                   sched_swept_next_valid,
    output logic        [CSL_BLOCK_INDEX_W-1:0]                    sched_swept_next_index
);

  localparam logic [CSL_CHANNEL_W-1:0] LAST_CHANNEL = CSL_CHANNEL_W'(CSL_CHANNELS - 1);

  // Slot, banks, commit masks, update flags, then the register files
  localparam int unsigned COPY_SLOT = 0;
  localparam int unsigned COPY_BANK = 1;
  localparam int unsigned COPY_COMMIT = 2;
  localparam int unsigned COPY_UPDATE = 3;
  localparam int unsigned COPY_COMMIT_READ = 4;
  localparam int unsigned COPY_UPDATE_READ = COPY_COMMIT_READ + CSL_COMMIT_READS;
  localparam int unsigned COPIES = COPY_UPDATE_READ + CSL_UPDATE_READS;

  logic                         sweep_active;
  logic [    CSL_CHANNEL_W-1:0] sweep_following;
  logic                         sweep_last;
  logic                         swept_valid;
  logic [CSL_BLOCK_INDEX_W-1:0] swept_index;

  // The sweep channel drives every slot read address, several hundred pins in
  // all. We keep one equal copy per group of readers so that no net carries
  // more than a few dozen, and the attribute stops synthesis from joining them.
  (* dont_touch = "true" *)
  logic [    CSL_CHANNEL_W-1:0] sweep_channel   [COPIES];

  // Sweep counter, with the following channel kept in its own flops so the
  // decisions taken a cycle ahead start from a flop, not an incrementer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active    <= 1'b0;
      sweep_following <= '0;
      sweep_last      <= 1'b0;
    end else if (front_track_block_valid) begin
      sweep_active    <= 1'b1;
      sweep_following <= CSL_CHANNEL_W'(1);
      sweep_last      <= 1'b0;
    end else if (sweep_active) begin
      sweep_active    <= !sweep_last;
      sweep_following <= sweep_following + 1'b1;
      sweep_last      <= sweep_following == LAST_CHANNEL;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        sweep_channel[copy] <= '0;
      end
    end else if (front_track_block_valid) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        sweep_channel[copy] <= '0;
      end
    end else if (sweep_active) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        sweep_channel[copy] <= sweep_following;
      end
    end
  end

  // Last sweep started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept_valid <= 1'b0;
      swept_index <= '0;
    end else if (front_track_block_valid) begin
      swept_valid <= 1'b1;
      swept_index <= front_track_block.index;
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

  // Last sweep started as of the next cycle, for the late-start checks that
  // the command decision registers a cycle ahead
  assign sched_swept_next_valid = front_track_block_valid || swept_valid;
  assign sched_swept_next_index = front_track_block_valid ? front_track_block.index : swept_index;

  // Slot of this cycle
  assign sched_slot_valid = sweep_active;
  assign sched_slot_channel = sweep_channel[COPY_SLOT];
  assign sched_slot_bank = sweep_channel[COPY_BANK][0];
  assign sched_slot_addr = sweep_channel[COPY_BANK][CSL_BANK_ADDR_W:1];
  assign sched_commit_channel = sweep_channel[COPY_COMMIT];
  assign sched_update_channel = sweep_channel[COPY_UPDATE];

  for (genvar copy = 0; copy < CSL_COMMIT_READS; copy++) begin : g_commit_read
    assign sched_commit_read[copy] = sweep_channel[COPY_COMMIT_READ+copy];
  end

  for (genvar copy = 0; copy < CSL_UPDATE_READS; copy++) begin : g_update_read
    assign sched_update_read[copy] = sweep_channel[COPY_UPDATE_READ+copy];
  end

endmodule
