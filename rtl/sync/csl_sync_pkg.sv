// Dump-side setup fields, settings and per-channel state
package csl_sync_pkg;
  import csl_pkg::*;

  // ST_SYNC
  localparam int unsigned CSL_BIT_LEN_W = 5;

  typedef struct packed {
    logic [CSL_SYNC_CFG_W-CSL_BIT_LEN_W-2:0] reserved;
    logic                                    use_data;
    logic [CSL_BIT_LEN_W-1:0]                bit_len;
  } csl_sync_cfg_t;

  // Histogram and secondary search
  localparam int unsigned CSL_BINS = 20;
  localparam int unsigned CSL_BIN_W = 8;
  localparam int unsigned CSL_SYNC_EPOCH_W = 16;
  localparam int unsigned CSL_HITS_W = 4;
  localparam int unsigned CSL_RUN_W = 5;
  localparam int unsigned CSL_PERIODS_LOG_W = 4;
  localparam int unsigned CSL_SIGNS_COUNT_W = 8;
  localparam int unsigned CSL_BIN_INDEX_W = 5;

  typedef logic [CSL_BIN_W-1:0] csl_bin_t;

  // Global settings, 0x0300 to 0x033F
  localparam logic [9:0] CSL_SYNC_REG_BIT = 10'h000;
  localparam logic [9:0] CSL_SYNC_REG_SEC = 10'h004;
  localparam logic [9:0] CSL_SYNC_REG_TIMEOUT = 10'h008;
  localparam logic [9:0] CSL_SYNC_REG_COUNT = 10'h00C;

  typedef struct packed {
    logic [CSL_BIN_W-1:0]         bit_count;
    logic [CSL_BIN_W-1:0]         bit_margin;
    logic [CSL_SIGNS_COUNT_W-1:0] sec_errors;
    logic [CSL_HITS_W-1:0]        sec_hits;
    logic [CSL_SYNC_EPOCH_W-1:0]  timeout;
  } csl_sync_settings_t;

  localparam csl_sync_settings_t CSL_SYNC_SETTINGS_RESET = '{
      bit_count: 8'd16,
      bit_margin: 8'd10,
      sec_errors: 8'd1,
      sec_hits: 4'd3,
      timeout: 16'd2000
  };

  // Channel state word in the SRAM
  typedef struct packed {
    logic [CSL_GENERATION_W-1:0]  generation;
    csl_sync_cfg_t                cfg;
    logic                         bit_sync;
    logic                         sec_sync;
    logic                         sync_fail;
    logic                         posted;
    logic                         post_seen;
    logic                         align_version;
    logic [CSL_SYNC_EPOCH_W-1:0]  dumps;
    logic                         sign;
    logic [CSL_BIN_INDEX_W-1:0]   bit_position;
    logic [CSL_BIN_INDEX_W-1:0]   bit_edge;
    csl_bin_t [CSL_BINS-1:0]      histogram;
    logic [CSL_SEC_MAX-1:0]       signs;
    logic [CSL_SIGNS_COUNT_W-1:0] signs_count;
    logic [CSL_RUN_W-1:0]         hits;
    logic [CSL_SIGNS_COUNT_W-1:0] since_hit;
    logic [CSL_SEC_INDEX_W-1:0]   code_index;
  } csl_sync_state_t;

endpackage
