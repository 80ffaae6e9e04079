// Context and setup banks of the 96 channels, two of each by channel parity,
// and the register file of the loop and dump-side words beside them.
// Slot reads and writebacks own their bank cycles by the sweep schedule. A
// start image and a host context read-back wait for a cycle where the banks of
// the channel's parity are idle, the start first. The words are written by a
// start and by a commit applied in stage 1, and read as the slot reaches the
// queue.
module csl_ctx_store
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot read
    input  logic                             life_store_read,
    input  logic                             sched_store_bank,
    input  logic       [CSL_BANK_ADDR_W-1:0] sched_store_addr,
    output csl_ctx_t                         store_slot_ctx_s1,
    output csl_slot_setup_t                  store_slot_setup_s1,

    // Writeback
    input logic                           wb_store_write,
    input logic                           wb_store_setup_write,
    input logic       [CSL_CHANNEL_W-1:0] wb_store_channel,
    input csl_ctx_t                       wb_store_ctx,
    input csl_slot_setup_t                wb_store_setup,

    // Loop and dump-side words: commit apply and queue-side read
    input  logic                           prep_cfg_write,
    input  logic           [CSL_CHANNEL_W-1:0] prep_cfg_channel,
    input  csl_cfg_words_t                     prep_cfg_words,
    input  csl_cfg_words_t                     prep_cfg_mask,
    input  logic                               integ_cfg_read,
    input  logic           [CSL_CHANNEL_W-1:0] integ_cfg_channel,
    output csl_cfg_words_t                     store_integ_cfg,

    // Start image
    input  logic                           life_store_start,
    input  logic       [CSL_CHANNEL_W-1:0] life_store_start_channel,
    input  csl_start_t                     life_store_start_image,
    output logic                           store_start_pending,
    output logic       [CSL_CHANNEL_W-1:0] store_start_channel,
    output logic                           store_start_written,
    output logic       [    CSL_BANKS-1:0] store_start_ready,

    // Context read-back
    input  logic                              host_track_ctx_req,
    input  logic          [CSL_CHANNEL_W-1:0] host_track_ctx_channel,
    output logic                              track_host_ctx_done,
    output csl_ctx_view_t                     track_host_ctx
);

  localparam int unsigned CTX_W = $bits(csl_ctx_t);
  localparam int unsigned SETUP_W = $bits(csl_slot_setup_t);

  // Start buffer
  logic                             start_held;
  logic       [  CSL_CHANNEL_W-1:0] start_held_channel;
  csl_start_t                       start_held_image;
  logic                             start_want;
  logic       [  CSL_CHANNEL_W-1:0] start_want_channel;
  csl_start_t                       start_want_image;
  logic                             start_write;
  csl_ctx_t                         start_ctx;

  // Read-back
  logic                             readback_busy;
  logic       [  CSL_CHANNEL_W-1:0] readback_channel;
  logic                             readback_read;
  logic                             readback_data;
  logic                             readback_bank_s1;

  // Bank ports
  logic       [      CSL_BANKS-1:0] bank_slot_read;
  logic       [      CSL_BANKS-1:0] bank_wb_write;
  logic       [      CSL_BANKS-1:0] bank_busy;
  logic       [      CSL_BANKS-1:0] bank_en;
  logic       [      CSL_BANKS-1:0] bank_write;
  logic       [      CSL_BANKS-1:0] bank_setup_en;
  logic       [      CSL_BANKS-1:0] bank_setup_write;
  logic       [CSL_BANK_ADDR_W-1:0] bank_addr          [CSL_BANKS];
  csl_ctx_t                         bank_wdata         [CSL_BANKS];
  csl_slot_setup_t                  bank_setup_wdata   [CSL_BANKS];
  logic       [          CTX_W-1:0] bank_rdata         [CSL_BANKS];
  logic       [        SETUP_W-1:0] bank_setup_rdata   [CSL_BANKS];
  logic                             slot_bank_s1;

  // Fixed users of each bank
  always_comb begin
    for (int bank = 0; bank < CSL_BANKS; bank++) begin
      bank_slot_read[bank] = life_store_read && (sched_store_bank == 1'(bank));
      bank_wb_write[bank]  = wb_store_write && (wb_store_channel[0] == 1'(bank));
      bank_busy[bank]      = bank_slot_read[bank] || bank_wb_write[bank];
    end
  end

  // An accepted start is written in its own cycle when the bank is idle, so a
  // start decided in the cycle before its block's sweep still reaches channel
  // 0 before that channel's read.
  assign start_want         = start_held || life_store_start;
  assign start_want_channel = start_held ? start_held_channel : life_store_start_channel;
  assign start_want_image   = start_held ? start_held_image : life_store_start_image;
  // An apply owns the write port of the words, and a start then waits a cycle
  assign start_write = start_want && !bank_busy[start_want_channel[0]] && !prep_cfg_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_held <= 1'b0;
    end else begin
      start_held <= start_want && !start_write;
    end
  end

  // Loaded in every cycle it is free, to keep the start decision off the
  // enables of several hundred flops. It is read only while start_held is set.
  always_ff @(posedge clk) begin
    if (!start_held) begin
      start_held_channel <= life_store_start_channel;
      start_held_image   <= life_store_start_image;
    end
  end

  // A start decided now would be written in this cycle
  assign store_start_ready   = (start_held || prep_cfg_write) ? '0 : ~bank_busy;
  assign store_start_pending = start_held;
  assign store_start_channel = start_held_channel;
  assign store_start_written = start_write;

  // Start context
  always_comb begin
    start_ctx = '0;
    start_ctx.start_block = start_want_image.start_block;
    start_ctx.carr_phase = start_want_image.carr_phase;
    start_ctx.carr_freq = start_want_image.carr_freq;
    start_ctx.code_frac = start_want_image.code_frac;
    start_ctx.code_chip = start_want_image.code_chip;
    start_ctx.code_rate = start_want_image.code_rate;
    start_ctx.epoch_at_first = (start_want_image.code_chip == '0) &&
        (start_want_image.code_frac < start_want_image.code_rate);
    start_ctx.first_interval = 1'b1;
  end

  // Read-back request
  assign readback_read = readback_busy && !readback_data && !bank_busy[readback_channel[0]] &&
      !(start_write && (start_want_channel[0] == readback_channel[0]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_busy       <= 1'b0;
      readback_data       <= 1'b0;
      track_host_ctx_done <= 1'b0;
    end else begin
      track_host_ctx_done <= readback_data;
      if (!readback_busy) begin
        readback_busy <= host_track_ctx_req && !track_host_ctx_done;
      end else if (readback_data) begin
        readback_busy <= 1'b0;
      end
      readback_data <= readback_read;
    end
  end

  always_ff @(posedge clk) begin
    if (!readback_busy) begin
      readback_channel <= host_track_ctx_channel;
    end
    if (readback_read) begin
      readback_bank_s1 <= readback_channel[0];
    end
  end

  // Read-back view, the NCO words of the context only
  /* verilator lint_off UNUSEDSIGNAL */
  csl_ctx_t readback_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign readback_ctx = csl_ctx_t'(bank_rdata[readback_bank_s1]);

  always_ff @(posedge clk) begin
    if (readback_data) begin
      track_host_ctx.carr_phase  <= readback_ctx.carr_phase;
      track_host_ctx.carr_freq   <= readback_ctx.carr_freq;
      track_host_ctx.carr_cycles <= readback_ctx.carr_cycles;
      track_host_ctx.code_frac   <= readback_ctx.code_frac;
      track_host_ctx.code_chip   <= readback_ctx.code_chip;
      track_host_ctx.code_rate   <= readback_ctx.code_rate;
      track_host_ctx.epoch_count <= readback_ctx.epoch_count;
    end
  end

  // Bank port selection. The start arrives late from the command checks, so
  // we keep start_write off the address and data selects. Below the slot read
  // and the writeback, start_aim picks the start address whenever start_here
  // would, and never in a cycle where the read-back owns the bank. The data
  // muxes take the writeback exactly when it writes, and the start otherwise.
  always_comb begin
    for (int bank = 0; bank < CSL_BANKS; bank++) begin
      logic start_here;
      logic start_aim;
      logic readback_here;
      start_here = start_write && (start_want_channel[0] == 1'(bank));
      start_aim = start_want && (start_want_channel[0] == 1'(bank)) && !prep_cfg_write;
      readback_here = readback_read && (readback_channel[0] == 1'(bank));
      bank_en[bank] = bank_busy[bank] || start_here || readback_here;
      bank_write[bank] = bank_wb_write[bank] || start_here;
      bank_setup_en[bank]    = bank_slot_read[bank] || start_here ||
          (bank_wb_write[bank] && wb_store_setup_write);
      bank_setup_write[bank] = bank_setup_en[bank] && !bank_slot_read[bank];
      if (bank_slot_read[bank]) begin
        bank_addr[bank] = sched_store_addr;
      end else if (bank_wb_write[bank]) begin
        bank_addr[bank] = wb_store_channel[CSL_BANK_ADDR_W:1];
      end else if (start_aim) begin
        bank_addr[bank] = start_want_channel[CSL_BANK_ADDR_W:1];
      end else begin
        bank_addr[bank] = readback_channel[CSL_BANK_ADDR_W:1];
      end
      bank_wdata[bank]       = bank_wb_write[bank] ? wb_store_ctx : start_ctx;
      bank_setup_wdata[bank] = bank_wb_write[bank] ? wb_store_setup :
          start_want_image.setup.slot;
    end
  end

  // Banks
  for (genvar bank = 0; bank < CSL_BANKS; bank++) begin : g_bank
    csl_sram_1p #(
        .WORDS(CSL_BANK_WORDS),
        .WIDTH(CTX_W)
    ) u_ctx (
        .clk  (clk),
        .en   (bank_en[bank]),
        .write(bank_write[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );

    csl_sram_1p #(
        .WORDS(CSL_BANK_WORDS),
        .WIDTH(SETUP_W)
    ) u_setup (
        .clk  (clk),
        .en   (bank_setup_en[bank]),
        .write(bank_setup_write[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_setup_wdata[bank]),
        .rdata(bank_setup_rdata[bank])
    );
  end

  // Slot read data
  always_ff @(posedge clk) begin
    if (life_store_read) begin
      slot_bank_s1 <= sched_store_bank;
    end
  end

  assign store_slot_ctx_s1   = csl_ctx_t'(bank_rdata[slot_bank_s1]);
  assign store_slot_setup_s1 = csl_slot_setup_t'(bank_setup_rdata[slot_bank_s1]);

  // Loop and dump-side words. The mask from the slot stage is all ones
  // unless an apply writes, so a start writes whole words.
  csl_cfg_words_t start_words;
  csl_cfg_words_t cfg_wdata;

  assign start_words.loop_cfg = start_want_image.setup.loop_cfg;
  assign start_words.sync_cfg = start_want_image.setup.sync_cfg;
  assign cfg_wdata = prep_cfg_write ? prep_cfg_words : start_words;

  csl_rf_1r1w_mask #(
      .WORDS(CSL_CHANNELS),
      .WIDTH(CSL_CFG_W)
  ) u_words (
      .clk       (clk),
      .write     (prep_cfg_write || start_write),
      .write_addr(prep_cfg_write ? prep_cfg_channel : start_want_channel),
      .wdata     (cfg_wdata),
      .wmask     (prep_cfg_mask),
      .read      (integ_cfg_read),
      .read_addr (integ_cfg_channel),
      .rdata     (store_integ_cfg)
  );

endmodule
