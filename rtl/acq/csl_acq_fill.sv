// Code buffer fill. One period of the job's pilot code is written into the
// code buffer, one chip per cycle from the LFSRs through the tracking path's
// step logic, or from code SRAM words fetched ahead through the shared port.
// A BOC(1,1) job writes each chip followed by its negation.
module csl_acq_fill
  import csl_pkg::*;
  import csl_codegen_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctrl_fill_start,
    input logic         ctrl_fill_stop,
    // Of the job only the LFSRs, memory flags, pilot code base, code length
    // and BOC flag are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_acq_job_t ctrl_fill_job,
    /* verilator lint_on UNUSEDSIGNAL */

    // Code SRAM port
    output logic                       acq_track_code_req,
    output logic [CSL_CODE_ADDR_W-1:0] acq_track_code_addr,
    input  logic                       track_acq_code_done,
    input  logic [CSL_CODE_DATA_W-1:0] track_acq_code_rdata,

    // Code buffer writes
    output logic                           fill_code_write,
    output logic [CSL_ACQ_CODE_ADDR_W-1:0] fill_code_addr,
    output logic [CSL_ACQ_CODE_WORD_W-1:0] fill_code_wdata,

    output logic fill_ctrl_done
);

  logic                                        running;
  logic                                        from_memory;
  logic                                        dual;
  logic              [         CSL_CHIP_W-1:0] chips_left;
  logic                                        chip_valid;
  logic                                        chip_bit;
  logic                                        chip_last;

  // LFSR source
  csl_slot_setup_t                             setup;
  csl_codegen_gen_t                            gen;
  csl_codegen_gen_t                            gen_next;
  csl_codegen_gen_t                            gen_first;
  /* verilator lint_off UNUSEDSIGNAL */
  csl_codegen_chip_t                           step_chip;
  /* verilator lint_on UNUSEDSIGNAL */

  // Memory source
  logic              [    CSL_CODE_ADDR_W-1:0] fetch_addr;
  logic              [         CSL_CHIP_W-1:0] words_left;
  logic              [    CSL_CODE_DATA_W-1:0] word_held     [2];
  logic              [                    1:0] words_held;
  logic              [      CSL_ACQ_BIT_W-1:0] word_bit;
  logic                                        word_end;
  logic                                        word_pop;
  logic                                        word_push;

  // Buffer writer
  logic              [    CSL_ACQ_ENTRY_W-1:0] entry;
  logic              [CSL_ACQ_CODE_WORD_W-1:0] assembly;
  logic              [CSL_ACQ_CODE_WORD_W-1:0] assembly_next;
  logic                                        write_now;

  // Setup seen by the step logic
  always_comb begin
    setup          = '0;
    setup.lfsr     = ctrl_fill_job.lfsr;
    setup.code_len = ctrl_fill_job.code_len;
  end

  assign from_memory = ctrl_fill_job.pilot_mem;
  assign dual = ctrl_fill_job.pilot_mem && ctrl_fill_job.data_mem;

  // LFSR load at chip 0
  always_comb begin
    gen_first = '0;
    for (int g = 0; g < 2; g++) begin
      gen_first.lfsr[g] = ctrl_fill_job.lfsr[g].init &
          csl_codegen_stage_mask(ctrl_fill_job.lfsr[g].stages);
      gen_first.left[g] = ctrl_fill_job.lfsr[g].short_len;
    end
  end

  csl_codegen_step u_step (
      .setup          (setup),
      .enable         (1'b1),
      .gen_in         (gen),
      .word_sel_in    (CSL_WORD_HELD),
      .epoch_end_in   (1'b0),
      .reload_in      (2'b00),
      .feedback_in    (2'b00),
      .gen_out        (gen_next),
      // The fill fetches its own code words, so the word select is left open,
      // and it runs one step a cycle, so the look-ahead is left open too
      /* verilator lint_off PINCONNECTEMPTY */
      .word_sel_out   (),
      .epoch_end_ahead(),
      .reload_ahead   (),
      .feedback_ahead (),
      /* verilator lint_on PINCONNECTEMPTY */
      .chip_out       (step_chip)
  );

  // Run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      chips_left <= '0;
    end else if (ctrl_fill_stop) begin
      running <= 1'b0;
    end else if (ctrl_fill_start) begin
      running    <= 1'b1;
      chips_left <= ctrl_fill_job.code_len;
    end else if (chip_valid) begin
      chips_left <= chips_left - CSL_CHIP_W'(1);
      if (chip_last) running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_fill_start) begin
      gen <= gen_first;
    end else if (chip_valid) begin
      gen <= gen_next;
    end
  end

  // Chip source
  assign chip_valid = running && (!from_memory || words_held != '0);
  assign chip_last  = chips_left == CSL_CHIP_W'(1);
  assign chip_bit   = from_memory ? word_held[0][word_bit] : step_chip.pilot_lfsr;

  // Memory words: one request held until done, the next fetched while the
  // current word is used
  assign word_end   = dual ? (word_bit == 5'd15) : (word_bit == 5'd31);
  assign word_pop   = chip_valid && from_memory && (word_end || chip_last);
  assign word_push  = acq_track_code_req && track_acq_code_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_track_code_req  <= 1'b0;
      acq_track_code_addr <= '0;
      fetch_addr          <= '0;
      words_left          <= '0;
      words_held          <= '0;
      word_bit            <= '0;
    end else begin
      if (word_push) acq_track_code_req <= 1'b0;

      if (ctrl_fill_start) begin
        fetch_addr <= ctrl_fill_job.mem_base_pilot;
        words_left <= dual ? CSL_CHIP_W'((ctrl_fill_job.code_len + CSL_CHIP_W'(15)) >> 4) :
            CSL_CHIP_W'((ctrl_fill_job.code_len + CSL_CHIP_W'(31)) >> 5);
        words_held <= '0;
        word_bit <= '0;
      end else begin
        if (running && from_memory && !ctrl_fill_stop && !acq_track_code_req &&
            words_left != '0 && words_held != 2'd2) begin
          acq_track_code_req  <= 1'b1;
          acq_track_code_addr <= fetch_addr;
          fetch_addr          <= fetch_addr + CSL_CODE_ADDR_W'(1);
          words_left          <= words_left - CSL_CHIP_W'(1);
        end
        words_held <= words_held + 2'(word_push) - 2'(word_pop);
        if (word_pop) begin
          word_bit <= '0;
        end else if (chip_valid && from_memory) begin
          word_bit <= word_bit + CSL_ACQ_BIT_W'(1);
        end
      end
    end
  end

  // A returned word lands behind the held one, or in front when the front
  // word leaves in the same cycle
  always_ff @(posedge clk) begin
    if (word_pop) word_held[0] <= word_held[1];
    if (word_push) begin
      if (words_held == 2'd0 || (words_held == 2'd1 && word_pop)) begin
        word_held[0] <= track_acq_code_rdata;
      end else begin
        word_held[1] <= track_acq_code_rdata;
      end
    end
  end

  // Buffer writer
  always_comb begin
    assembly_next = assembly;
    if (ctrl_fill_job.boc) begin
      assembly_next[entry[CSL_ACQ_BIT_W-1:0]]      = chip_bit;
      assembly_next[entry[CSL_ACQ_BIT_W-1:0]|5'd1] = !chip_bit;
    end else begin
      assembly_next[entry[CSL_ACQ_BIT_W-1:0]] = chip_bit;
    end
  end

  assign write_now = chip_valid &&
      (chip_last || (ctrl_fill_job.boc ? entry[CSL_ACQ_BIT_W-1:0] == 5'd30 :
                                         entry[CSL_ACQ_BIT_W-1:0] == 5'd31));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry           <= '0;
      assembly        <= '0;
      fill_code_write <= 1'b0;
      fill_code_addr  <= '0;
      fill_code_wdata <= '0;
      fill_ctrl_done  <= 1'b0;
    end else begin
      fill_code_write <= 1'b0;
      fill_ctrl_done  <= 1'b0;
      if (ctrl_fill_start) begin
        entry    <= '0;
        assembly <= '0;
      end else if (chip_valid && !ctrl_fill_stop) begin
        entry <= entry + (ctrl_fill_job.boc ? CSL_ACQ_ENTRY_W'(2) : CSL_ACQ_ENTRY_W'(1));
        if (write_now) begin
          assembly        <= '0;
          fill_code_write <= 1'b1;
          fill_code_addr  <= entry[CSL_ACQ_ENTRY_W-1:CSL_ACQ_BIT_W];
          fill_code_wdata <= assembly_next;
        end else begin
          assembly <= assembly_next;
        end
        if (chip_last) fill_ctrl_done <= 1'b1;
      end
    end
  end

endmodule
