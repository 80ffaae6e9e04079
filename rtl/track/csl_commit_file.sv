// Pending commit entries, one per channel.
// Field values live in one register file per field group, so a commit writes
// only the groups it names, and the mask bits live in reset flops. A slot read
// takes the mask and clears it in the same cycle. A commit in that cycle sets
// its bits after the clear and writes a register file that still returns the
// old word to that read, so it stays pending whole.
module csl_commit_file
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commit merge
    input logic                                   life_commit_write,
    input logic               [CSL_CHANNEL_W-1:0] life_commit_channel,
    input logic               [   CSL_FIELDS-1:0] life_commit_mask,
    input csl_commit_fields_t                     life_commit_fields,

    // Clear by start
    input logic                     life_store_start,
    input logic [CSL_CHANNEL_W-1:0] life_store_start_channel,

    // Slot read, applied or aborted
    input  logic                                                         sched_slot_valid,
    input  logic               [   CSL_CHANNEL_W-1:0]                    sched_slot_channel,
    input  logic               [CSL_COMMIT_READS-1:0][CSL_CHANNEL_W-1:0] sched_read_channel,
    input  logic                                                         life_read_apply,
    input  logic                                                         life_read_abort,
    output logic               [      CSL_FIELDS-1:0]                    commit_read_mask,
    output csl_commit_fields_t                                           commit_slot_fields_s1,

    output logic [CSL_CHANNELS-1:0] commit_life_pending,
    output logic [CSL_CHANNELS-1:0] commit_restart_pending
);

  localparam int unsigned CORR_W = 2 * CSL_OFFSET_W;
  localparam int unsigned INTERVAL_W = CSL_INTERVAL_W + $bits(csl_align_e) + CSL_SHIFT_W;
  localparam int unsigned LOOP_W = $bits(csl_loop_cfg_t);
  localparam int unsigned WORDS_W = CSL_SYNC_CFG_W + LOOP_W;

  logic [CSL_FIELDS-1:0] mask           [CSL_CHANNELS];

  logic [CSL_FIELDS-1:0] group_write;
  logic [    CORR_W-1:0] corr_wdata;
  logic [    CORR_W-1:0] corr_rdata;
  logic [INTERVAL_W-1:0] interval_wdata;
  logic [INTERVAL_W-1:0] interval_rdata;
  logic [   WORDS_W-1:0] words_wmask;

  // Mask flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        mask[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        logic clear;
        logic merge;
        clear = (sched_slot_valid && (sched_slot_channel == CSL_CHANNEL_W'(channel)) &&
                 (life_read_apply || life_read_abort)) ||
            (life_store_start && (life_store_start_channel == CSL_CHANNEL_W'(channel)));
        merge = life_commit_write && (life_commit_channel == CSL_CHANNEL_W'(channel));
        if (clear || merge) begin
          mask[channel] <= (clear ? '0 : mask[channel]) | (merge ? life_commit_mask : '0);
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      commit_life_pending[channel] = mask[channel] != '0;
      commit_restart_pending[channel] = mask[channel][CSL_FIELD_INTERVAL] ||
          mask[channel][CSL_FIELD_SYNC];
    end
  end

  always_comb begin
    commit_read_mask = '0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (sched_slot_channel == CSL_CHANNEL_W'(channel)) commit_read_mask = mask[channel];
    end
  end

  // Field groups, each register file with its own copy of the read address
  assign group_write = life_commit_write ? life_commit_mask : '0;
  assign corr_wdata = {life_commit_fields.offset_early, life_commit_fields.offset_very_early};
  assign interval_wdata = {
    life_commit_fields.interval_epochs, life_commit_fields.align, life_commit_fields.sum_shift
  };

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(CSL_FREQ_W)
  ) u_carr_freq (
      .clk       (clk),
      .write     (group_write[CSL_FIELD_CARR_FREQ]),
      .write_addr(life_commit_channel),
      .wdata     (life_commit_fields.carr_freq),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[0]),
      .rdata     (commit_slot_fields_s1.carr_freq)
  );

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(CSL_RATE_W)
  ) u_code_rate (
      .clk       (clk),
      .write     (group_write[CSL_FIELD_CODE_RATE]),
      .write_addr(life_commit_channel),
      .wdata     (life_commit_fields.code_rate),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[1]),
      .rdata     (commit_slot_fields_s1.code_rate)
  );

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(CORR_W)
  ) u_corr (
      .clk       (clk),
      .write     (group_write[CSL_FIELD_CORR]),
      .write_addr(life_commit_channel),
      .wdata     (corr_wdata),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[2]),
      .rdata     (corr_rdata)
  );

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(INTERVAL_W)
  ) u_interval (
      .clk       (clk),
      .write     (group_write[CSL_FIELD_INTERVAL]),
      .write_addr(life_commit_channel),
      .wdata     (interval_wdata),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[3]),
      .rdata     (interval_rdata)
  );

  // The tap setup shares the input mode's copy of the read address
  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH($bits(csl_shape_setup_t))
  ) u_shape (
      .clk       (clk),
      .write     (group_write[CSL_FIELD_SHAPE]),
      .write_addr(life_commit_channel),
      .wdata     (life_commit_fields.shape),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[4]),
      .rdata     (commit_slot_fields_s1.shape)
  );

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(1)
  ) u_one_bit (
      .clk       (clk),
      .write     (group_write[CSL_FIELD_INPUT_MODE]),
      .write_addr(life_commit_channel),
      .wdata     (life_commit_fields.one_bit),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[4]),
      .rdata     (commit_slot_fields_s1.one_bit)
  );

  // Loop and sync words share one register file, written word by word
  always_comb begin
    words_wmask = '0;
    for (int word = 0; word < CSL_LOOP_WORDS; word++) begin
      words_wmask[32*word+:32] = {32{life_commit_mask[CSL_FIELD_LOOP+word]}};
    end
    words_wmask[LOOP_W+:CSL_SYNC_CFG_W] = {CSL_SYNC_CFG_W{life_commit_mask[CSL_FIELD_SYNC]}};
  end

  csl_rf_1r1w_mask #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(WORDS_W)
  ) u_words (
      .clk       (clk),
      .write     (life_commit_write && (words_wmask != '0)),
      .write_addr(life_commit_channel),
      .wdata     ({life_commit_fields.sync_cfg, life_commit_fields.loop_cfg}),
      .wmask     (words_wmask),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[5]),
      .rdata     ({commit_slot_fields_s1.sync_cfg, commit_slot_fields_s1.loop_cfg})
  );

  assign {commit_slot_fields_s1.offset_early, commit_slot_fields_s1.offset_very_early} = corr_rdata;
  assign {commit_slot_fields_s1.interval_epochs, commit_slot_fields_s1.align,
          commit_slot_fields_s1.sum_shift} = interval_rdata;

endmodule
