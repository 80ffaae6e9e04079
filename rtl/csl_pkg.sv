// Shared widths, encodings and structs of the baseband
package csl_pkg;

  // Schedule
  localparam int unsigned CSL_CHANNELS = 96;
  localparam int unsigned CSL_CHANNEL_W = 7;
  localparam int unsigned CSL_BLOCK_SAMPLES = 16;
  localparam int unsigned CSL_SAMPLE_INDEX_W = 4;
  localparam int unsigned CSL_SAMPLE_CYCLES = 10;
  localparam int unsigned CSL_BLOCK_CYCLES = 160;
  localparam int unsigned CSL_BANKS = 2;
  localparam int unsigned CSL_BANK_WORDS = 48;
  localparam int unsigned CSL_BANK_ADDR_W = 6;

  // Copies of the sweep channel register for the commit and update files
  localparam int unsigned CSL_COMMIT_READS = 6;
  localparam int unsigned CSL_UPDATE_READS = 3;

  // Cycle-exact latencies that the interface specification names
  localparam int unsigned CSL_SWEEP_DELAY = 40;
  localparam int unsigned CSL_SLOT_LATENCY = 31;

  // Stage latencies inside the slot pipeline
  localparam int unsigned CSL_NCO_LATENCY = 5;
  localparam int unsigned CSL_CODEGEN_LATENCY = 6;
  localparam int unsigned CSL_CORR_LATENCY = 9;

  // Time base
  localparam int unsigned CSL_SAMPLE_COUNT_W = 64;
  localparam int unsigned CSL_BLOCK_INDEX_W = 60;

  // Input samples and conditioning
  localparam int unsigned CSL_FE_W = 4;
  localparam int unsigned CSL_DC_ACC_W = 24;
  localparam int unsigned CSL_COND_W = 14;
  localparam int unsigned CSL_THRESH_W = 12;
  localparam int unsigned CSL_SERVO_WINDOW = 1024;
  localparam int unsigned CSL_OCC_W = 12;
  localparam int unsigned CSL_HIST_BINS = 16;
  localparam int unsigned CSL_HIST_W = 11;

  // NCOs
  localparam int unsigned CSL_PHASE_W = 32;
  localparam int unsigned CSL_FREQ_W = 32;
  localparam int unsigned CSL_CYCLES_W = 40;
  // Bit where the cycle count adds split
  localparam int unsigned CSL_CYCLES_SPLIT = 20;
  localparam int unsigned CSL_FRAC_W = 32;
  localparam int unsigned CSL_RATE_W = 32;
  localparam logic [CSL_RATE_W-1:0] CSL_RATE_MAX = 32'h6000_0000;
  localparam int unsigned CSL_CHIP_W = 20;
  localparam int unsigned CSL_CODE_LEN_MIN = 16;
  localparam int unsigned CSL_EPOCH_W = 32;
  localparam int unsigned CSL_CARR_TABLE_W = 5;
  localparam int unsigned CSL_CARR_VALUE_W = 4;
  localparam int unsigned CSL_REL_CHIP_W = 3;
  localparam int unsigned CSL_FRAC_TOP_W = 5;
  // Low bits of a status block that the residual needs, since 16 x 2^28 = 2^32
  localparam int unsigned CSL_STATUS_BLOCK_W = 28;

  // Code generator
  localparam int unsigned CSL_LFSR_W = 27;
  localparam int unsigned CSL_LFSR_STAGES_W = 5;
  localparam int unsigned CSL_SHORT_W = 20;
  localparam int unsigned CSL_SEC_MAX = 128;
  localparam int unsigned CSL_SEC_INDEX_W = 7;
  localparam int unsigned CSL_SEC_LEN_W = 8;
  localparam int unsigned CSL_BOC_W = 3;
  localparam int unsigned CSL_BOC_LOG2_MAX = 4;
  localparam int unsigned CSL_CODE_MEM_WORDS = 4096;
  localparam int unsigned CSL_CODE_ADDR_W = 12;
  localparam int unsigned CSL_CODE_DATA_W = 32;
  localparam int unsigned CSL_CODEGEN_STATE_W = 256;

  // Correlators and integration
  localparam int unsigned CSL_CORRELATORS = 6;
  localparam int unsigned CSL_ACC_W = 24;
  localparam int unsigned CSL_OFFSET_W = 5;
  localparam int unsigned CSL_OFFSET_MAX = 16;
  localparam int unsigned CSL_INTERVAL_W = 5;
  localparam int unsigned CSL_INTERVAL_MAX = 20;
  localparam int unsigned CSL_SHIFT_W = 2;
  localparam int unsigned CSL_GENERATION_W = 2;

  // Shape taps: offsets in 1/32 chip within +/-48 of the prompt
  localparam int unsigned CSL_SHAPE_TAPS = 8;
  localparam int unsigned CSL_SHAPE_OFFSET_W = 8;
  // Low boundary bits that pair a shape entry with its dump
  localparam int unsigned CSL_SHAPE_TAG_W = 16;
  localparam int unsigned CSL_SHAPE_STEP_W = 6;
  localparam int unsigned CSL_SHAPE_SPAN = 48;
  localparam int unsigned CSL_SHAPE_STEP_MAX = 32;

  // Dump rate: the shortest interval must reach this many samples at the
  // checked code rate, 2,048 plus the loop's 6.25% of rate
  localparam int unsigned CSL_MIN_INTERVAL_SAMPLES = 2176;

  // Queues and records
  localparam int unsigned CSL_DUMP_QUEUE_DUMPS = 96;
  localparam int unsigned CSL_DUMP_QUEUE_MARKERS = 96;
  localparam int unsigned CSL_RECORD_FIFO_DEPTH = 192;
  // Flagged dumps between the shape FIFO's push and the record builder: the
  // queue's dump places, the dump side's buffer and the loop unit's entry
  localparam int unsigned CSL_SHAPE_FIFO_NEED = 105;
  localparam int unsigned CSL_SHAPE_FIFO_DEPTH = 128;
  localparam int unsigned CSL_RECORD_W = 512;
  localparam int unsigned CSL_RECORD_BEATS = 8;
  localparam int unsigned CSL_RING_PTR_W = 17;
  localparam int unsigned CSL_RING_SIZE_LOG2_MIN = 6;
  localparam int unsigned CSL_RING_SIZE_LOG2_MAX = 16;
  localparam int unsigned CSL_SEQ_W = 32;

  // Buses
  localparam int unsigned CSL_AXIL_ADDR_W = 16;
  localparam int unsigned CSL_AXIL_DATA_W = 32;
  localparam int unsigned CSL_AXI_ADDR_W = 40;
  localparam int unsigned CSL_AXI_DATA_W = 64;
  localparam int unsigned CSL_AXI_MAX_OUTSTANDING = 8;
  localparam int unsigned CSL_AXI_OUTSTANDING_W = $clog2(CSL_AXI_MAX_OUTSTANDING + 1);
  localparam logic [1:0] CSL_AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] CSL_AXI_RESP_SLVERR = 2'b10;

  // Correlator order in sums, records and replicas
  typedef enum logic [2:0] {
    CSL_CORR_VERY_EARLY = 3'd0,
    CSL_CORR_EARLY      = 3'd1,
    CSL_CORR_PROMPT     = 3'd2,
    CSL_CORR_LATE       = 3'd3,
    CSL_CORR_VERY_LATE  = 3'd4,
    CSL_CORR_DATA       = 3'd5
  } csl_corr_e;

  // Channel lifecycle
  typedef enum logic [2:0] {
    CSL_CH_STOPPED    = 3'd0,
    CSL_CH_ARMED      = 3'd1,
    CSL_CH_WAIT_EPOCH = 3'd2,
    CSL_CH_RUNNING    = 3'd3,
    CSL_CH_STOPPING   = 3'd4
  } csl_ch_state_e;

  // Started: waiting for the epoch, running or stopping
  function automatic logic csl_ch_started(input csl_ch_state_e state);
    return (state == CSL_CH_WAIT_EPOCH) || (state == CSL_CH_RUNNING) || (state == CSL_CH_STOPPING);
  endfunction

  typedef enum logic [2:0] {
    CSL_OP_COMMIT = 3'd0,
    CSL_OP_START  = 3'd1,
    CSL_OP_STOP   = 3'd2,
    CSL_OP_ABORT  = 3'd3
  } csl_op_e;

  typedef enum logic [2:0] {
    CSL_RESULT_ACCEPTED    = 3'd0,
    CSL_RESULT_BAD_CHANNEL = 3'd1,
    CSL_RESULT_BUSY        = 3'd2,
    CSL_RESULT_LATE        = 3'd3,
    CSL_RESULT_NOT_RUNNING = 3'd4,
    CSL_RESULT_BAD_FIELD   = 3'd5,
    CSL_RESULT_STOPPED     = 3'd6,
    CSL_RESULT_TOO_FAST    = 3'd7
  } csl_result_e;

  typedef enum logic [1:0] {
    CSL_ALIGN_CODE      = 2'd0,
    CSL_ALIGN_BIT       = 2'd1,
    CSL_ALIGN_SECONDARY = 2'd2
  } csl_align_e;

  typedef enum logic [7:0] {
    CSL_RECORD_DUMP  = 8'h01,
    CSL_RECORD_MEAS  = 8'h02,
    CSL_RECORD_SHAPE = 8'h03
  } csl_record_type_e;

  // Commit field mask bits
  localparam int unsigned CSL_FIELD_CARR_FREQ = 0;
  localparam int unsigned CSL_FIELD_CODE_RATE = 1;
  localparam int unsigned CSL_FIELD_CORR = 2;
  localparam int unsigned CSL_FIELD_INTERVAL = 3;
  localparam int unsigned CSL_FIELD_INPUT_MODE = 4;
  localparam int unsigned CSL_FIELD_LOOP = 5;
  localparam int unsigned CSL_FIELD_SYNC = 13;
  localparam int unsigned CSL_FIELD_SHAPE = 14;
  localparam int unsigned CSL_FIELDS = 15;

  // Loop and dump-side setup words, staged in ST_LOOP[w] and ST_SYNC
  localparam int unsigned CSL_LOOP_WORDS = 8;
  localparam int unsigned CSL_SYNC_CFG_W = 16;
  typedef logic [CSL_LOOP_WORDS-1:0][31:0] csl_loop_cfg_t;

  // One 16-sample block of conditioned samples
  typedef struct packed {
    logic [CSL_BLOCK_INDEX_W-1:0] index;
    logic [CSL_BLOCK_SAMPLES-1:0] sign_i;
    logic [CSL_BLOCK_SAMPLES-1:0] mag_i;
    logic [CSL_BLOCK_SAMPLES-1:0] sign_q;
    logic [CSL_BLOCK_SAMPLES-1:0] mag_q;
    logic [CSL_BLOCK_SAMPLES-1:0] blank;
  } csl_block_t;

  // Strobe of the block being swept
  typedef struct packed {
    logic                          valid;
    logic [CSL_SAMPLE_INDEX_W-1:0] sample;
    logic [CSL_SEQ_W-1:0]          index;
  } csl_strobe_t;

  // Channel setup
  typedef struct packed {
    logic [CSL_LFSR_W-1:0]        taps;
    logic [CSL_LFSR_W-1:0]        init;
    logic [CSL_LFSR_W-1:0]        mask_pilot;
    logic [CSL_LFSR_W-1:0]        mask_data;
    logic [CSL_SHORT_W-1:0]       short_len;
    logic [CSL_LFSR_STAGES_W-1:0] stages;
    logic                         galois;
    logic                         epoch_reset;
  } csl_lfsr_setup_t;

  // Shape tap setup, staged in ST_SHAPE. Tap k sits at first + k x step
  typedef struct packed {
    logic                                 enable;
    logic signed [CSL_SHAPE_OFFSET_W-1:0] first;
    logic [CSL_SHAPE_STEP_W-1:0]          step;
  } csl_shape_setup_t;

  // The setup as the slots and the setup banks carry it
  typedef struct packed {
    csl_shape_setup_t           shape;
    csl_lfsr_setup_t [1:0]      lfsr;
    logic                       pilot_mem;
    logic                       data_mem;
    logic                       mux;
    logic [CSL_BOC_W-1:0]       boc_log2;
    logic [CSL_CODE_ADDR_W-1:0] mem_base_pilot;
    logic [CSL_CODE_ADDR_W-1:0] mem_base_data;
    logic [CSL_CHIP_W-1:0]      code_len;
    logic [CSL_SEC_MAX-1:0]     sec_pilot;
    logic [CSL_SEC_LEN_W-1:0]   sec_pilot_len;
    logic [CSL_SEC_INDEX_W-1:0] sec_pilot_init;
    logic [CSL_SEC_MAX-1:0]     sec_data;
    logic [CSL_SEC_LEN_W-1:0]   sec_data_len;
    logic [CSL_SEC_INDEX_W-1:0] sec_data_init;
    logic [CSL_OFFSET_W-1:0]    offset_early;
    logic [CSL_OFFSET_W-1:0]    offset_very_early;
    logic [CSL_INTERVAL_W-1:0]  interval_epochs;
    csl_align_e                 align;
    logic [CSL_SHIFT_W-1:0]     sum_shift;
    logic                       one_bit;
  } csl_slot_setup_t;

  // Channel setup: the slot part in the upper bits, then the loop and
  // dump-side words, which stay out of the slot pipeline
  typedef struct packed {
    csl_slot_setup_t           slot;
    csl_loop_cfg_t             loop_cfg;
    logic [CSL_SYNC_CFG_W-1:0] sync_cfg;
  } csl_setup_t;

  // Loop and dump-side words of a channel as the register file beside the
  // banks holds them
  typedef struct packed {
    logic [CSL_SYNC_CFG_W-1:0] sync_cfg;
    csl_loop_cfg_t             loop_cfg;
  } csl_cfg_words_t;

  localparam int unsigned CSL_CFG_W = $bits(csl_cfg_words_t);

  // Channel context, one word of a bank
  typedef logic signed [CSL_ACC_W-1:0] csl_acc_t;

  typedef struct packed {
    csl_acc_t i;
    csl_acc_t q;
  } csl_sum_t;

  typedef struct packed {
    logic [CSL_BLOCK_INDEX_W-1:0]   start_block;
    logic [CSL_PHASE_W-1:0]         carr_phase;
    logic [CSL_FREQ_W-1:0]          carr_freq;
    logic [CSL_CYCLES_W-1:0]        carr_cycles;
    logic [CSL_FRAC_W-1:0]          code_frac;
    logic [CSL_CHIP_W-1:0]          code_chip;
    logic [CSL_RATE_W-1:0]          code_rate;
    logic [CSL_EPOCH_W-1:0]         epoch_count;
    logic                           epoch_at_first;
    logic [CSL_INTERVAL_W-1:0]      interval_count;
    logic                           boundary_seen;
    logic                           first_interval;
    logic                           freq_committed;
    logic                           saturated;
    logic [CSL_PHASE_W-1:0]         start_phase;
    logic                           setup_version;
    logic                           commit_wrote_carr;
    logic                           commit_wrote_rate;
    logic [CSL_CODEGEN_STATE_W-1:0] codegen;
    csl_sum_t [CSL_CORRELATORS-1:0] acc;
    logic                           tap_partial;
    logic [CSL_SHAPE_TAPS-1:0]      tap_saturated;
    csl_sum_t [CSL_SHAPE_TAPS-1:0]  tap_acc;
  } csl_ctx_t;

  // Commit fields and start image
  typedef struct packed {
    logic [CSL_FREQ_W-1:0]     carr_freq;
    logic [CSL_RATE_W-1:0]     code_rate;
    logic [CSL_OFFSET_W-1:0]   offset_early;
    logic [CSL_OFFSET_W-1:0]   offset_very_early;
    logic [CSL_INTERVAL_W-1:0] interval_epochs;
    csl_align_e                align;
    logic [CSL_SHIFT_W-1:0]    sum_shift;
    logic                      one_bit;
    csl_loop_cfg_t             loop_cfg;
    logic [CSL_SYNC_CFG_W-1:0] sync_cfg;
    csl_shape_setup_t          shape;
  } csl_commit_fields_t;

  typedef struct packed {
    logic [CSL_BLOCK_INDEX_W-1:0] start_block;
    logic [CSL_PHASE_W-1:0]       carr_phase;
    logic [CSL_FREQ_W-1:0]        carr_freq;
    logic [CSL_RATE_W-1:0]        code_rate;
    logic [CSL_FRAC_W-1:0]        code_frac;
    logic [CSL_CHIP_W-1:0]        code_chip;
    csl_setup_t                   setup;
  } csl_start_t;

  // Host command to the tracking path
  typedef struct packed {
    csl_op_e                  op;
    logic [CSL_CHANNEL_W-1:0] channel;
    logic [CSL_FIELDS-1:0]    mask;
    csl_start_t               image;
  } csl_cmd_t;

  // Interval alignment found by the dump side. The channel is aligned from
  // its first epoch after the target block, where both secondary indices
  // take sec_index if sec_valid is set
  typedef struct packed {
    logic                       valid;
    logic                       sec_valid;
    logic [CSL_SEC_INDEX_W-1:0] sec_index;
  } csl_align_t;

  // Loop status, in effect from an update's target block
  typedef struct packed {
    logic [15:0]            cn0;
    logic [15:0]            flags;
    logic [CSL_PHASE_W-1:0] residual_phase;
    logic [CSL_FREQ_W-1:0]  residual_rate;
  } csl_loop_status_t;

  // Status flag bits that the dump side owns
  localparam int unsigned CSL_FLAG_BIT_SYNC = 8;
  localparam int unsigned CSL_FLAG_SEC_SYNC = 9;
  localparam int unsigned CSL_FLAG_SYNC_FAIL = 10;

  // Loop update, applied at its target block
  typedef struct packed {
    logic [CSL_BLOCK_INDEX_W-1:0] target_block;
    logic [CSL_GENERATION_W-1:0]  generation;
    logic                         setup_version;
    logic                         carr_freq_valid;
    logic                         code_rate_valid;
    logic                         cycle_step_valid;
    logic                         status_valid;
    logic [CSL_FREQ_W-1:0]        carr_freq;
    logic [CSL_RATE_W-1:0]        code_rate;
    logic signed [15:0]           cycle_step;
    logic [CSL_PHASE_W-1:0]       phase_step;
    csl_loop_status_t             status;
  } csl_update_t;

  // Alignment post from the dump side, kept beside the loop update and
  // applied at its own target block
  typedef struct packed {
    logic [CSL_BLOCK_INDEX_W-1:0] target_block;
    logic [CSL_GENERATION_W-1:0]  generation;
    logic                         align_version;
    csl_align_t                   align;
  } csl_align_post_t;

  // Channel status seen by the host
  typedef struct packed {
    csl_ch_state_e               state;
    logic [CSL_GENERATION_W-1:0] generation;
    logic                        commit_pending;
    logic                        abort_pending;
    logic                        setup_version;
    csl_result_e                 last_result;
  } csl_ch_status_t;

  // Context read-back
  typedef struct packed {
    logic [CSL_PHASE_W-1:0]  carr_phase;
    logic [CSL_FREQ_W-1:0]   carr_freq;
    logic [CSL_CYCLES_W-1:0] carr_cycles;
    logic [CSL_FRAC_W-1:0]   code_frac;
    logic [CSL_CHIP_W-1:0]   code_chip;
    logic [CSL_RATE_W-1:0]   code_rate;
    logic [CSL_EPOCH_W-1:0]  epoch_count;
  } csl_ctx_view_t;

  // NCO results for one block
  typedef struct packed {
    logic [CSL_REL_CHIP_W-1:0] rel_chip;
    logic [CSL_FRAC_TOP_W-1:0] frac_top;
  } csl_code_pos_t;

  typedef struct packed {
    logic [CSL_BLOCK_SAMPLES-1:0][CSL_CARR_TABLE_W-1:0] carr_index;
    csl_code_pos_t [CSL_BLOCK_SAMPLES-1:0]              code_pos;
    logic                                               epoch_valid;
    logic [CSL_SAMPLE_INDEX_W-1:0]                      epoch_sample;
    logic [CSL_PHASE_W-1:0]                             epoch_phase;
    logic [CSL_PHASE_W-1:0]                             meas_carr_phase;
    logic [CSL_CYCLES_W-1:0]                            meas_carr_cycles;
    logic [CSL_FRAC_W-1:0]                              meas_code_frac;
    logic [CSL_CHIP_W-1:0]                              meas_code_chip;
    logic [CSL_EPOCH_W-1:0]                             meas_epoch_count;
  } csl_nco_res_t;

  // Carrier table of the wipe-off, round(7 cos) and round(7 sin) at the
  // centre of each phase of the first quadrant
  typedef logic signed [CSL_CARR_VALUE_W-1:0] csl_carrier_t;

  function automatic csl_carrier_t csl_carr_cos(input logic [CSL_CARR_TABLE_W-3:0] step);
    case (step)
      3'd0: return 4'sd7;
      3'd1: return 4'sd7;
      3'd2: return 4'sd6;
      3'd3: return 4'sd5;
      3'd4: return 4'sd4;
      3'd5: return 4'sd3;
      3'd6: return 4'sd2;
      default: return 4'sd1;
    endcase
  endfunction

  function automatic csl_carrier_t csl_carr_sin(input logic [CSL_CARR_TABLE_W-3:0] step);
    return csl_carr_cos(~step);
  endfunction

  // Replica chips per correlator and sample, each -1, 0 or +1
  typedef logic signed [1:0] csl_chip_t;
  localparam csl_chip_t CSL_CHIP_PLUS = 2'sb01;
  localparam csl_chip_t CSL_CHIP_MINUS = 2'sb11;
  typedef csl_chip_t [CSL_CORRELATORS-1:0][CSL_BLOCK_SAMPLES-1:0] csl_replica_t;
  typedef csl_chip_t [CSL_SHAPE_TAPS-1:0][CSL_BLOCK_SAMPLES-1:0] csl_tap_replica_t;

  // One slot travelling down the pipeline
  typedef struct packed {
    logic                         valid;
    logic                         active;
    logic [CSL_CHANNEL_W-1:0]     channel;
    csl_ch_state_e                state;
    logic [CSL_GENERATION_W-1:0]  generation;
    logic                         start_apply;
    logic                         commit_apply;
    logic [CSL_FIELDS-1:0]        commit_mask;
    csl_block_t                   block;
    csl_strobe_t                  strobe;
    csl_slot_setup_t              setup;
    csl_ctx_t                     ctx;
    csl_nco_res_t                 nco;
    csl_replica_t                 replica;
    csl_tap_replica_t             tap_replica;
    logic                         interval_closed;
  } csl_slot_t;

  // Dump queue entry. A start or apply marker carries a csl_marker_t in its sums
  typedef struct packed {
    logic                           start_marker;
    logic                           apply_marker;
    logic [CSL_CHANNEL_W-1:0]       channel;
    logic [CSL_GENERATION_W-1:0]    generation;
    logic                           setup_version;
    logic                           last;
    logic                           first;
    logic                           saturated;
    logic                           freq_committed;
    logic                           gap;
    logic                           shape;
    logic [CSL_SAMPLE_COUNT_W-1:0]  boundary;
    csl_sum_t [CSL_CORRELATORS-1:0] sums;
    logic [CSL_PHASE_W-1:0]         start_phase;
    logic [CSL_FREQ_W-1:0]          carr_freq;
    logic [CSL_RATE_W-1:0]          code_rate;
    logic [CSL_INTERVAL_W-1:0]      interval_epochs;
    logic                           one_bit;
    csl_align_e                     align;
    logic                           aligned;
    logic [CSL_SEC_MAX-1:0]         sec_code;
    logic [CSL_SEC_LEN_W-1:0]       sec_len;
    logic [CSL_SEC_INDEX_W-1:0]     sec_index;
  } csl_dump_t;

  // Tap sums of a dump with SHAPE, in the shape FIFO beside the dump queue
  typedef struct packed {
    logic [CSL_CHANNEL_W-1:0]             channel;
    logic [CSL_GENERATION_W-1:0]          generation;
    logic [CSL_SHAPE_TAG_W-1:0]           boundary_tag;
    logic                                 setup_version;
    logic                                 partial;
    logic [CSL_SHAPE_TAPS-1:0]            saturated;
    logic signed [CSL_SHAPE_OFFSET_W-1:0] first;
    logic [CSL_SHAPE_STEP_W-1:0]          step;
    csl_sum_t [CSL_SHAPE_TAPS-1:0]        sums;
  } csl_shape_t;

  // Dump or marker that found the dump queue full
  typedef struct packed {
    logic [CSL_CHANNEL_W-1:0] channel;
  } csl_queue_drop_t;

  // Setup carried by a start or apply marker: the channel's loop and sync
  // setup after the commit, and the fields that the commit named
  localparam int unsigned CSL_MARKER_PAD_W =
      $bits(csl_sum_t) * CSL_CORRELATORS - CSL_FIELDS - CSL_SYNC_CFG_W - $bits(csl_loop_cfg_t);

  typedef struct packed {
    logic [CSL_MARKER_PAD_W-1:0] pad;
    logic [CSL_FIELDS-1:0]       mask;
    logic [CSL_SYNC_CFG_W-1:0]   sync_cfg;
    csl_loop_cfg_t               loop_cfg;
  } csl_marker_t;

  // Sync results that travel with each dump to the loop unit. The loop puts
  // the three flags into its flags (dump record and loop status update),
  // and only the sync checker reads sync_event and align.
  typedef struct packed {
    logic       bit_sync;
    logic       sec_sync;
    logic       sync_fail;
    logic       sync_event;
    csl_align_t align;
  } csl_sync_info_t;

  // Loop results that fill the last eight bytes of a dump record
  typedef struct packed {
    logic [15:0] phase_err;
    logic [15:0] code_err;
    logic [15:0] cn0;
    logic [15:0] flags;
  } csl_loop_res_t;

  // Dump fields that make a dump record, kept by the ring writer from the
  // dump's arrival. The sequence number stays in the top bits.
  typedef struct packed {
    logic [CSL_SEQ_W-1:0]           seq;
    logic [CSL_CHANNEL_W-1:0]       channel;
    logic [CSL_GENERATION_W-1:0]    generation;
    logic                           setup_version;
    logic                           gap;
    logic                           shape;
    logic                           aligned;
    logic                           last;
    logic                           first;
    logic                           saturated;
    logic                           freq_committed;
    logic [CSL_SAMPLE_COUNT_W-1:0]  boundary;
    csl_sum_t [CSL_CORRELATORS-1:0] sums;
    logic [CSL_PHASE_W-1:0]         start_phase;
    csl_loop_res_t                  loop_res;
  } csl_dump_record_t;

  // Measurement of one channel at a strobe
  typedef struct packed {
    logic [CSL_CHANNEL_W-1:0]    channel;
    logic [CSL_GENERATION_W-1:0] generation;
    csl_ch_state_e               state;
    logic [CSL_FRAC_W-1:0]       code_frac;
    logic [CSL_CHIP_W-1:0]       code_chip;
    logic [CSL_EPOCH_W-1:0]      epoch_count;
    logic [CSL_RATE_W-1:0]       code_rate;
    logic [CSL_PHASE_W-1:0]      carr_phase;
    logic [CSL_FREQ_W-1:0]       carr_freq;
    logic [CSL_CYCLES_W-1:0]     carr_cycles;
    logic [15:0]                 cn0;
    logic [15:0]                 status;
    logic [31:0]                 residual;
  } csl_meas_t;

  // Input conditioning setup and statistics
  typedef struct packed {
    logic                    one_bit;
    logic                    dc_enable;
    logic                    servo_enable;
    logic [3:0]              dc_shift;
    logic [CSL_OCC_W-1:0]    target;
    logic [7:0]              step;
  } csl_ic_cfg_t;

  typedef struct packed {
    logic [CSL_THRESH_W-1:0]                            thresh;
    logic [CSL_OCC_W-1:0]                               occupancy;
    logic signed [15:0]                                 dc_i;
    logic signed [15:0]                                 dc_q;
    logic [31:0]                                        proto_errors;
    logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0]           hist_i;
    logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0]           hist_q;
  } csl_ic_stat_t;

  // One conditioned sample for acquisition, after notch filters and blanking
  typedef struct packed {
    logic [CSL_SAMPLE_COUNT_W-1:0] count;
    logic signed [CSL_COND_W-1:0]  i;
    logic signed [CSL_COND_W-1:0]  q;
    logic                          blank;
  } csl_cond_sample_t;

  // Register window of a unit behind the host: one request at a time, its
  // valid high for one cycle, answered by a done pulse in a later cycle. The
  // address is the byte offset in the window
  typedef struct packed {
    logic        write;
    logic [9:0]  addr;
    logic [31:0] wdata;
  } csl_win_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } csl_win_rsp_t;

  // Time base setup
  typedef struct packed {
    logic [CSL_SAMPLE_COUNT_W-1:0] compare;
    logic [31:0]                   period;
    logic                          periodic;
    logic                          on_pps;
  } csl_compare_t;

endpackage
