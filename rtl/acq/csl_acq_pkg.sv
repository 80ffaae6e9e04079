// Widths, job layout and result layout of the acquisition unit
package csl_acq_pkg;
  import csl_pkg::*;

  // Queue and window
  localparam int unsigned CSL_ACQ_QUEUE_DEPTH = 16;
  localparam int unsigned CSL_ACQ_QUEUE_ADDR_W = 4;
  localparam int unsigned CSL_ACQ_QUEUE_COUNT_W = 5;
  localparam int unsigned CSL_ACQ_WINDOW_BYTES = 256;
  localparam int unsigned CSL_ACQ_SEQ_W = 16;
  localparam int unsigned CSL_ACQ_RESULT_DEPTH = 4;
  localparam int unsigned CSL_ACQ_RESULT_ADDR_W = 2;
  localparam int unsigned CSL_ACQ_RESULT_COUNT_W = 3;

  // Code buffer, one bit per entry
  localparam int unsigned CSL_ACQ_ENTRIES_MAX = 16384;
  localparam int unsigned CSL_ACQ_ENTRIES_MIN = 512;
  localparam int unsigned CSL_ACQ_ENTRY_W = 14;
  localparam int unsigned CSL_ACQ_LEN_W = 15;
  localparam int unsigned CSL_ACQ_CODE_WORDS = 512;
  localparam int unsigned CSL_ACQ_CODE_ADDR_W = 9;
  localparam int unsigned CSL_ACQ_CODE_WORD_W = 32;
  localparam int unsigned CSL_ACQ_BIT_W = 5;

  // Snapshot, four samples of 4-bit I and Q to a word
  localparam int unsigned CSL_ACQ_SNAP_LEN_W = 16;
  localparam int unsigned CSL_ACQ_SNAP_WORDS = 8192;
  localparam int unsigned CSL_ACQ_SNAP_ADDR_W = 13;
  localparam int unsigned CSL_ACQ_SNAP_WORD_W = 32;
  localparam int unsigned CSL_ACQ_SAMPLE_W = 8;
  localparam int unsigned CSL_ACQ_LANE_W = 2;
  localparam int unsigned CSL_ACQ_MAG_W = 3;
  localparam int unsigned CSL_ACQ_INDEX_W = 26;

  // Resampler
  localparam int unsigned CSL_ACQ_BOX_SUM_W = 21;
  localparam int unsigned CSL_ACQ_THRESH_W = 13;

  // Search
  localparam int unsigned CSL_ACQ_HYPS = 512;
  localparam int unsigned CSL_ACQ_HYP_INDEX_W = 9;
  localparam int unsigned CSL_ACQ_HYP_W = 15;
  localparam int unsigned CSL_ACQ_BINS_W = 7;
  localparam int unsigned CSL_ACQ_BIN_W = 6;
  localparam int unsigned CSL_ACQ_COH_W = 5;
  localparam int unsigned CSL_ACQ_NONCOH_W = 7;
  localparam int unsigned CSL_ACQ_SHIFT_W = 3;
  localparam int unsigned CSL_ACQ_WIPE_W = 9;
  localparam int unsigned CSL_ACQ_COH_SUM_W = 24;
  localparam int unsigned CSL_ACQ_ROUND_W = 16;
  localparam int unsigned CSL_ACQ_POWER_W = 32;

  // Detection and handover
  localparam int unsigned CSL_ACQ_PEAKS = 4;
  localparam int unsigned CSL_ACQ_PEAK_LIST = 8;
  localparam int unsigned CSL_ACQ_SEP_HYPS_W = 4;
  localparam int unsigned CSL_ACQ_SEP_BINS_W = 2;
  localparam int unsigned CSL_ACQ_FLOOR_W = 56;
  localparam int unsigned CSL_ACQ_THR_W = 16;
  localparam int unsigned CSL_ACQ_PERIOD_W = 16;
  localparam int unsigned CSL_ACQ_MARGIN = 64;
  localparam int unsigned CSL_ACQ_CYCLES_W = 32;
  localparam int unsigned CSL_ACQ_DIGIT_W = 16;

  typedef enum logic [1:0] {
    CSL_ACQ_PUSH_ACCEPTED  = 2'd0,
    CSL_ACQ_PUSH_FULL      = 2'd1,
    CSL_ACQ_PUSH_BAD_FIELD = 2'd2,
    CSL_ACQ_PUSH_ABORTING  = 2'd3
  } csl_acq_push_e;

  typedef enum logic [2:0] {
    CSL_ACQ_HO_NONE     = 3'd0,
    CSL_ACQ_HO_ACCEPTED = 3'd1,
    CSL_ACQ_HO_BUSY     = 3'd2,
    CSL_ACQ_HO_LATE     = 3'd3,
    CSL_ACQ_HO_REFUSED  = 3'd4,
    CSL_ACQ_HO_RANGE    = 3'd5
  } csl_acq_ho_e;

  typedef enum logic [1:0] {
    CSL_ACQ_JOB_SEARCHED = 2'd0,
    CSL_ACQ_JOB_MISMATCH = 2'd1
  } csl_acq_job_status_e;

  // One queued job
  typedef struct packed {
    csl_lfsr_setup_t [1:0]       lfsr;
    logic                        pilot_mem;
    logic                        data_mem;
    logic                        boc;
    logic [CSL_CODE_ADDR_W-1:0]  mem_base_pilot;
    logic [CSL_CODE_ADDR_W-1:0]  mem_base_data;
    logic [CSL_CHIP_W-1:0]       code_len;
    logic [CSL_RATE_W-1:0]       rate;
    logic [CSL_FREQ_W-1:0]       freq;
    logic [CSL_FREQ_W-1:0]       freq_step;
    logic [CSL_ACQ_BINS_W-1:0]   bin_count;
    logic [CSL_ACQ_COH_W-1:0]    coherent;
    logic [CSL_ACQ_NONCOH_W-1:0] noncoherent;
    logic [CSL_ACQ_SHIFT_W-1:0]  shift;
    logic [CSL_ACQ_THRESH_W-1:0] thresh;
    logic                        new_snapshot;
    logic [CSL_ACQ_THR_W-1:0]    thr;
    logic [CSL_ACQ_SEP_HYPS_W-1:0] sep_hyps;
    logic [CSL_ACQ_SEP_BINS_W-1:0] sep_bins;
    logic                        handover;
    logic [CSL_CHANNEL_W-1:0]    channel;
    logic [CSL_ACQ_PERIOD_W-1:0] period;
    logic [CSL_FREQ_W-1:0]       ho_freq;
    logic [CSL_FREQ_W-1:0]       ho_freq_step;
  } csl_acq_job_t;

  // Tracking setup that a handover adds to the job's code
  typedef struct packed {
    logic [CSL_SEC_MAX-1:0]     sec_pilot;
    logic [CSL_SEC_LEN_W-1:0]   sec_pilot_len;
    logic [CSL_SEC_INDEX_W-1:0] sec_pilot_init;
    logic [CSL_SEC_MAX-1:0]     sec_data;
    logic [CSL_SEC_LEN_W-1:0]   sec_data_len;
    logic [CSL_SEC_INDEX_W-1:0] sec_data_init;
    logic [CSL_OFFSET_W-1:0]    offset_early;
    logic [CSL_OFFSET_W-1:0]    offset_very_early;
    logic [CSL_INTERVAL_W-1:0]  interval_epochs;
    logic [1:0]                 align;
    logic [CSL_SHIFT_W-1:0]     sum_shift;
    logic                       one_bit;
    csl_loop_cfg_t              loop_cfg;
    logic [CSL_SYNC_CFG_W-1:0]  sync_cfg;
    csl_shape_setup_t           shape;
  } csl_acq_template_t;

  typedef struct packed {
    logic [CSL_ACQ_HYP_W-1:0]   hyp;
    logic [CSL_ACQ_BIN_W-1:0]   bin;
    logic [CSL_ACQ_POWER_W-1:0] power;
  } csl_acq_peak_t;

  // Posted result of one job
  typedef struct packed {
    csl_acq_job_status_e               job_status;
    logic                              detected;
    logic                              saturated;
    logic                              short_snap;
    csl_acq_ho_e                       handover;
    logic [CSL_SAMPLE_COUNT_W-1:0]     snap_start;
    logic [CSL_ACQ_FLOOR_W-1:0]        floor_sum;
    logic [CSL_ACQ_CYCLES_W-1:0]       capture_cycles;
    logic [CSL_ACQ_CYCLES_W-1:0]       search_cycles;
    csl_acq_peak_t [CSL_ACQ_PEAKS-1:0] peaks;
    logic [CSL_BLOCK_INDEX_W-1:0]      ho_block;
    logic [CSL_CHIP_W-1:0]             ho_chip;
    logic [CSL_FRAC_W-1:0]             ho_frac;
  } csl_acq_result_t;

  // Carry-save row of three operands, the carry not yet shifted up. Callers
  // with narrower operands zero-extend them and keep the low bits.
  localparam int unsigned CSL_ACQ_CARRY_SAVE_W = CSL_ACQ_POWER_W;

  typedef struct packed {
    logic [CSL_ACQ_CARRY_SAVE_W-1:0] sum;
    logic [CSL_ACQ_CARRY_SAVE_W-1:0] carry;
  } csl_acq_carry_save_t;

  function automatic csl_acq_carry_save_t csl_acq_carry_save(
      input logic [CSL_ACQ_CARRY_SAVE_W-1:0] first, input logic [CSL_ACQ_CARRY_SAVE_W-1:0] second,
      input logic [CSL_ACQ_CARRY_SAVE_W-1:0] third);
    csl_acq_carry_save_t row;
    row.sum   = first ^ second ^ third;
    row.carry = (first & second) | (first & third) | (second & third);
    return row;
  endfunction

  // Sample tag travelling with a snapshot sample to the correlators
  typedef struct packed {
    logic                     valid;
    logic                     zero;
    logic                     last;
    logic                     pass_last;
    logic                     copy_next;
    logic                     next_from_first;
    logic                     first_interval;
    logic                     last_interval;
    logic                     job_last;
    logic [CSL_ACQ_HYP_W-1:0] base;
    logic [CSL_ACQ_BIN_W-1:0] bin;
  } csl_acq_tag_t;

  // Coherent sums of one hypothesis leaving the holding bank
  typedef struct packed {
    logic                                valid;
    logic                                first_interval;
    logic                                last_interval;
    logic                                job_last;
    logic [CSL_ACQ_HYP_W-1:0]            hyp;
    logic [CSL_ACQ_BIN_W-1:0]            bin;
    logic signed [CSL_ACQ_COH_SUM_W-1:0] sum_i;
    logic signed [CSL_ACQ_COH_SUM_W-1:0] sum_q;
  } csl_acq_drain_t;

  // Noncoherent power of one cell of a pass's last interval
  typedef struct packed {
    logic                       valid;
    logic                       counted;
    logic                       job_last;
    logic [CSL_ACQ_HYP_W-1:0]   hyp;
    logic [CSL_ACQ_BIN_W-1:0]   bin;
    logic [CSL_ACQ_POWER_W-1:0] power;
  } csl_acq_cell_t;

endpackage
