// Loop unit setup, state and constants
package csl_loop_pkg;
  import csl_pkg::*;

  localparam int unsigned CSL_LOOP_TARGET_DELAY = 128;
  localparam logic [15:0] CSL_LOOP_PLI_RESTART = 16'h7FFF;
  localparam int unsigned CSL_LOOP_WIN_W = 9;
  localparam int unsigned CSL_LOOP_POWER_SUM_W = 40;
  localparam int unsigned CSL_LOOP_CN0_LOG2_MIN = 1;
  localparam int unsigned CSL_LOOP_CN0_LOG2_MAX = 8;
  localparam logic [15:0] CSL_LOOP_DB_PER_LOG2 = 16'd12330;
  localparam int unsigned CSL_LOOP_DB_SHIFT = 12;
  localparam logic signed [31:0] CSL_LOOP_AMPLITUDE_MAX = 32'sh007F_FFFF;
  localparam int unsigned CSL_LOOP_PROMPT_SHIFT = 7;
  localparam int unsigned CSL_LOOP_RECIP_W = 16;
  localparam int unsigned CSL_LOOP_RECIP_DIVISOR_W = 20;
  localparam int unsigned CSL_LOOP_STEP_SPAN = 2048;
  localparam int unsigned CSL_LOOP_CYCLE_STEP_W = 16;

  // Status flag bits of the loop unit
  localparam int unsigned CSL_FLAG_LOCK = 0;
  localparam int unsigned CSL_FLAG_CN0_VALID = 1;
  localparam int unsigned CSL_FLAG_LOCK_LOSS = 2;
  localparam int unsigned CSL_FLAG_PHASE_JUMP = 3;
  localparam int unsigned CSL_FLAG_HALF_CYCLE = 4;
  localparam int unsigned CSL_FLAG_BOC_FALSE_LOCK = 5;
  localparam int unsigned CSL_FLAG_PCPC = 6;
  localparam int unsigned CSL_FLAG_CLOSED = 7;
  localparam int unsigned CSL_FLAG_SLIPS = 12;

  // Gain word, applied to a 16-bit error as (e * m) << s
  typedef struct packed {
    logic [5:0] shift;
    logic [9:0] mantissa;
  } csl_loop_gain_t;

  typedef struct packed {
    logic           carr_en;
    logic           code_en;
    logic           third;
    logic           fll_en;
    logic [1:0]     carr_disc;
    logic           carr_data;
    logic           fll_data;
    logic           dll_wide;
    logic           pcpc;
    logic           aid_en;
    logic [3:0]     cn0_log2;
    logic [3:0]     pli_shift;
    logic [5:0]     lock_thr;
    logic [5:0]     jump_thr;
    csl_loop_gain_t kp;
    csl_loop_gain_t kf;
    csl_loop_gain_t ka;
    csl_loop_gain_t kff;
    csl_loop_gain_t kfa;
    csl_loop_gain_t kdp;
    csl_loop_gain_t kdi;
    logic [15:0]    cn0_offset;
    logic [23:0]    aid_ratio;
    logic [3:0]     h2_shift;
    csl_loop_gain_t k1;
    csl_loop_gain_t k2;
    logic [31:0]    reserved;
  } csl_loop_setup_t;

  // Per-channel state, one word of the state RAM
  typedef struct packed {
    logic [63:0]                     v;
    logic [63:0]                     a;
    logic [63:0]                     vc;
    logic [31:0]                     f_ref;
    logic [31:0]                     r_ref;
    logic [31:0]                     prev_i;
    logic [31:0]                     prev_q;
    logic                            prev_valid;
    logic [15:0]                     e_prev;
    logic [15:0]                     pli;
    logic                            locked;
    logic [3:0]                      slips;
    logic [15:0]                     cn0;
    logic                            cn0_valid;
    logic [CSL_LOOP_WIN_W-1:0]       win_count;
    logic [31:0]                     sum_i;
    logic [31:0]                     sum_q;
    logic [CSL_LOOP_POWER_SUM_W-1:0] sum_p;
    logic [CSL_INTERVAL_W-1:0]       epochs;
    logic                            one_bit;
    logic                            pcpc_on;
    logic [31:0]                     theta;
    logic [31:0]                     omega;
    logic [31:0]                     g;
    logic [31:0]                     raw_prev;
    logic                            raw_valid;
    logic [31:0]                     step;
    logic                            step_valid;
    logic [CSL_SAMPLE_COUNT_W-1:0]   bound_prev;
    logic                            bound_valid;
    logic [31:0]                     res_phase;
    logic [31:0]                     res_rate;
    logic [CSL_BLOCK_INDEX_W-1:0]    res_target;
    logic                            res_valid;
  } csl_loop_state_t;

  function automatic csl_loop_setup_t csl_loop_decode(input csl_loop_cfg_t cfg);
    csl_loop_setup_t setup;
    setup.carr_en    = cfg[0][0];
    setup.code_en    = cfg[0][1];
    setup.third      = cfg[0][2];
    setup.fll_en     = cfg[0][3];
    setup.carr_disc  = cfg[0][5:4];
    setup.carr_data  = cfg[0][6];
    setup.fll_data   = cfg[0][7];
    setup.dll_wide   = cfg[0][8];
    setup.pcpc       = cfg[0][9];
    setup.aid_en     = cfg[0][10];
    setup.cn0_log2   = cfg[0][15:12];
    setup.pli_shift  = cfg[0][19:16];
    setup.lock_thr   = cfg[0][25:20];
    setup.jump_thr   = cfg[0][31:26];
    setup.kp         = cfg[1][15:0];
    setup.kf         = cfg[1][31:16];
    setup.ka         = cfg[2][15:0];
    setup.kff        = cfg[2][31:16];
    setup.kfa        = cfg[3][15:0];
    setup.kdp        = cfg[3][31:16];
    setup.kdi        = cfg[4][15:0];
    setup.cn0_offset = cfg[4][31:16];
    setup.aid_ratio  = cfg[5][23:0];
    setup.h2_shift   = cfg[5][27:24];
    setup.k1         = cfg[6][15:0];
    setup.k2         = cfg[6][31:16];
    setup.reserved   = cfg[7];
    return setup;
  endfunction

  // Window limited to 1..8
  function automatic logic [3:0] csl_loop_cn0_log2(input logic [3:0] value);
    if (value < 4'(CSL_LOOP_CN0_LOG2_MIN)) return 4'(CSL_LOOP_CN0_LOG2_MIN);
    if (value > 4'(CSL_LOOP_CN0_LOG2_MAX)) return 4'(CSL_LOOP_CN0_LOG2_MAX);
    return value;
  endfunction

  // Restart of the C/N0 and lock windows and the FLL history
  function automatic csl_loop_state_t csl_loop_restart(input csl_loop_state_t state);
    csl_loop_state_t result;
    result            = state;
    result.cn0        = '0;
    result.cn0_valid  = 1'b0;
    result.win_count  = '0;
    result.sum_i      = '0;
    result.sum_q      = '0;
    result.sum_p      = '0;
    result.pli        = CSL_LOOP_PLI_RESTART;
    result.locked     = 1'b0;
    result.prev_valid = 1'b0;
    return result;
  endfunction

  // round(256 log2(1 + j / 64)), entry j at index j
  localparam logic [63:0][7:0] CSL_LOOP_LOG_TABLE = {
    8'd253,
    8'd250,
    8'd247,
    8'd244,
    8'd241,
    8'd238,
    8'd235,
    8'd232,
    8'd229,
    8'd226,
    8'd223,
    8'd220,
    8'd216,
    8'd213,
    8'd210,
    8'd207,
    8'd203,
    8'd200,
    8'd197,
    8'd193,
    8'd190,
    8'd186,
    8'd183,
    8'd179,
    8'd176,
    8'd172,
    8'd169,
    8'd165,
    8'd161,
    8'd157,
    8'd154,
    8'd150,
    8'd146,
    8'd142,
    8'd138,
    8'd134,
    8'd130,
    8'd126,
    8'd122,
    8'd118,
    8'd113,
    8'd109,
    8'd105,
    8'd100,
    8'd96,
    8'd92,
    8'd87,
    8'd82,
    8'd78,
    8'd73,
    8'd68,
    8'd63,
    8'd59,
    8'd54,
    8'd49,
    8'd44,
    8'd38,
    8'd33,
    8'd28,
    8'd22,
    8'd17,
    8'd11,
    8'd6,
    8'd0
  };

  // log2 in 2^-8 units from the leading one and the six bits below it
  function automatic logic [15:0] csl_loop_log2(input logic [63:0] value);
    logic [5:0] msb;
    logic [5:0] fraction;
    msb = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (value[bit_index]) msb = 6'(bit_index);
    end
    fraction = 6'((value << (6'd63 - msb)) >> 57);
    return {2'b00, msb, 8'h00} + {8'h00, CSL_LOOP_LOG_TABLE[fraction]};
  endfunction

  // Sums of the loop filters, in csl_loop_calc and csl_loop_sum_select
  localparam int unsigned CSL_LOOP_CALC_TERMS = 7;

  typedef enum logic [4:0] {
    SUM_A_KA,
    SUM_A_KFA,
    SUM_V_A,
    SUM_V_KF,
    SUM_V_KFF,
    SUM_FS_KP,
    SUM_FS_ROUND,
    SUM_A_G,
    SUM_V_A_PCPC,
    SUM_V_G,
    SUM_FS_PCPC,
    SUM_VC_KDI,
    SUM_RS_KDP,
    SUM_RS_ROUND,
    SUM_AID_1,
    SUM_AID_2,
    SUM_AID_3,
    SUM_RATE,
    SUM_RATE_SPAN,
    SUM_CYCLES
  } csl_loop_sum_e;

endpackage
