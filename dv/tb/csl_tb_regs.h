// Register map of csl_baseband as seen from the host
#pragma once

#include <cstdint>

namespace csl_tb::reg {

// Global
constexpr uint16_t ID = 0x0000;
constexpr uint16_t VERSION = 0x0004;
constexpr uint16_t CONFIG = 0x0008;
constexpr uint16_t CONTROL = 0x000C;
constexpr uint16_t TIME_LO = 0x0010;
constexpr uint16_t TIME_HI = 0x0014;
constexpr uint16_t IRQ_STATUS = 0x0020;
constexpr uint16_t IRQ_ENABLE = 0x0024;
constexpr uint16_t ERR_STATUS = 0x0028;
constexpr uint16_t REFUSE_COUNT = 0x002C;
constexpr uint16_t QUEUE_DROP_COUNT = 0x0030;
constexpr uint16_t QUEUE_DROP_CHAN = 0x0034;

// Time base
constexpr uint16_t PPS_CMP_LO = 0x0040;
constexpr uint16_t PPS_CMP_HI = 0x0044;
constexpr uint16_t PPS_PERIOD = 0x0048;
constexpr uint16_t PPS_CTRL = 0x004C;
constexpr uint16_t PPS_WIDTH = 0x0050;
constexpr uint16_t STB_CMP_LO = 0x0060;
constexpr uint16_t STB_CMP_HI = 0x0064;
constexpr uint16_t STB_PERIOD = 0x0068;
constexpr uint16_t STB_CTRL = 0x006C;
constexpr uint16_t STB_COUNT = 0x0070;
constexpr uint16_t STB_LAST_LO = 0x0074;
constexpr uint16_t STB_LAST_HI = 0x0078;

// Input conditioning
constexpr uint16_t IC_CTRL = 0x0100;
constexpr uint16_t IC_THRESH = 0x0104;
constexpr uint16_t IC_TARGET = 0x0108;
constexpr uint16_t IC_STEP = 0x010C;
constexpr uint16_t IC_OCC = 0x0110;
constexpr uint16_t IC_DC_I = 0x0114;
constexpr uint16_t IC_DC_Q = 0x0118;
constexpr uint16_t IC_PROTO_ERR = 0x011C;
constexpr uint16_t IC_NOTCH1_CTRL = 0x0120;
constexpr uint16_t IC_NOTCH1_EST = 0x0124;
constexpr uint16_t IC_NOTCH2_CTRL = 0x0128;
constexpr uint16_t IC_NOTCH2_EST = 0x012C;
constexpr uint16_t IC_BLANK_CTRL = 0x0130;
constexpr uint16_t IC_BLANK_THRESH = 0x0134;
constexpr uint16_t IC_BLANK_COUNT = 0x0138;
constexpr uint16_t IC_HIST_I = 0x0140;
constexpr uint16_t IC_HIST_Q = 0x0180;

// Channel staging
constexpr uint16_t ST_CARR_PHASE = 0x0200;
constexpr uint16_t ST_CARR_FREQ = 0x0204;
constexpr uint16_t ST_CODE_RATE = 0x0208;
constexpr uint16_t ST_CODE_FRAC = 0x020C;
constexpr uint16_t ST_CODE_CHIP = 0x0210;
constexpr uint16_t ST_CODE_LEN = 0x0214;
constexpr uint16_t ST_START_LO = 0x0218;
constexpr uint16_t ST_START_HI = 0x021C;
constexpr uint16_t ST_GEN_CTRL = 0x0220;
constexpr uint16_t ST_MEM_BASE = 0x0224;
constexpr uint16_t ST_LFSR_TAPS = 0x0230;
constexpr uint16_t ST_LFSR_INIT = 0x0234;
constexpr uint16_t ST_LFSR_MASK_P = 0x0238;
constexpr uint16_t ST_LFSR_MASK_D = 0x023C;
constexpr uint16_t ST_LFSR_SHORT = 0x0240;
constexpr uint16_t ST_LFSR_MODE = 0x0244;
constexpr uint16_t ST_LFSR_STRIDE = 0x0020;
constexpr uint16_t ST_SEC_CTRL = 0x0270;
constexpr uint16_t ST_SEC_PILOT = 0x0280;
constexpr uint16_t ST_SEC_DATA = 0x0290;
constexpr uint16_t ST_CORR = 0x02A0;
constexpr uint16_t ST_INTERVAL = 0x02A4;
constexpr uint16_t ST_MASK = 0x02A8;
constexpr uint16_t CMD = 0x02B0;
constexpr uint16_t ST_LOOP = 0x02C0;
constexpr uint16_t ST_SYNC = 0x02E0;
constexpr uint16_t ST_SHAPE = 0x02E4;

// Unit windows
constexpr uint16_t COND_WINDOW = 0x0120;
constexpr uint16_t SYNC_WINDOW = 0x0300;
constexpr uint16_t LOOP_WINDOW = 0x0340;
constexpr uint16_t ACQ_WINDOW = 0x0800;

// Dump side
constexpr uint16_t SYNC_BIT = 0x0300;
constexpr uint16_t SYNC_SEC = 0x0304;
constexpr uint16_t SYNC_TIMEOUT = 0x0308;
constexpr uint16_t SYNC_COUNT = 0x030C;

// Channel status and context read-back
constexpr uint16_t CH_STATUS = 0x0400;
constexpr uint16_t CTX_SEL = 0x0600;
constexpr uint16_t CTX_CARR_PHASE = 0x0604;
constexpr uint16_t CTX_CARR_FREQ = 0x0608;
constexpr uint16_t CTX_CYCLES_LO = 0x060C;
constexpr uint16_t CTX_CYCLES_HI = 0x0610;
constexpr uint16_t CTX_CODE_FRAC = 0x0614;
constexpr uint16_t CTX_CODE_CHIP = 0x0618;
constexpr uint16_t CTX_CODE_RATE = 0x061C;
constexpr uint16_t CTX_EPOCH = 0x0620;
constexpr uint16_t CH_LOOP = 0x0A00;

// Rings
constexpr uint16_t DUMP_RING = 0x0700;
constexpr uint16_t MEAS_RING = 0x0740;
constexpr uint16_t RING_BASE_LO = 0x00;
constexpr uint16_t RING_BASE_HI = 0x04;
constexpr uint16_t RING_SIZE_LOG2 = 0x08;
constexpr uint16_t RING_CTRL = 0x0C;
constexpr uint16_t RING_RD_PTR = 0x10;
constexpr uint16_t RING_WR_PTR = 0x14;
constexpr uint16_t RING_DROP_COUNT = 0x18;
constexpr uint16_t RING_ERR_ADDR_LO = 0x1C;
constexpr uint16_t RING_ERR_ADDR_HI = 0x20;
constexpr uint16_t RING_WATERMARK = 0x24;
constexpr uint16_t RING_TIMEOUT = 0x28;
constexpr uint16_t RING_SEQ = 0x2C;

// Code memory
constexpr uint16_t CODE_MEM = 0x4000;
constexpr int CODE_MEM_WORDS = 4096;

}  // namespace csl_tb::reg

namespace csl_tb {

// Field encodings
enum Op { OP_COMMIT = 0, OP_START = 1, OP_STOP = 2, OP_ABORT = 3 };

enum Result {
  RESULT_ACCEPTED = 0,
  RESULT_BAD_CHANNEL = 1,
  RESULT_BUSY = 2,
  RESULT_LATE = 3,
  RESULT_NOT_RUNNING = 4,
  RESULT_BAD_FIELD = 5,
  RESULT_STOPPED = 6,
  RESULT_TOO_FAST = 7
};

enum State { STATE_STOPPED = 0, STATE_ARMED = 1, STATE_WAIT_EPOCH = 2, STATE_RUNNING = 3, STATE_STOPPING = 4 };

constexpr int RESP_OKAY = 0;
constexpr int RESP_SLVERR = 2;

constexpr uint32_t ERR_DUMP_AXI = 1u << 0;
constexpr uint32_t ERR_MEAS_AXI = 1u << 1;
constexpr uint32_t ERR_DUMP_DROP = 1u << 2;
constexpr uint32_t ERR_MEAS_DROP = 1u << 3;
constexpr uint32_t ERR_INPUT_PROTOCOL = 1u << 4;
constexpr uint32_t ERR_UPDATE_MISSED = 1u << 5;
constexpr uint32_t ERR_START_LATE = 1u << 6;
constexpr uint32_t ERR_START_BUSY = 1u << 7;
constexpr uint32_t ERR_COMPARE_REFUSED = 1u << 8;
constexpr uint32_t ERR_STROBE_REFUSED = 1u << 9;
constexpr uint32_t ERR_CMD_REFUSED = 1u << 10;
constexpr uint32_t ERR_LOOP_LATE = 1u << 11;
constexpr uint32_t ERR_QUEUE_DROP = 1u << 12;
constexpr uint32_t ERR_SHAPE_PAIR = 1u << 13;

constexpr uint32_t IRQ_DUMP_WATERMARK = 1u << 0;
constexpr uint32_t IRQ_DUMP_TIMEOUT = 1u << 1;
constexpr uint32_t IRQ_MEAS_DONE = 1u << 2;
constexpr uint32_t IRQ_PPS = 1u << 3;
constexpr uint32_t IRQ_STROBE = 1u << 4;
constexpr uint32_t IRQ_ERROR = 1u << 8;
constexpr uint32_t IRQ_ACQ_DONE = 1u << 16;
constexpr uint32_t IRQ_LOOP_EVENT = 1u << 17;
constexpr uint32_t IRQ_SYNC_EVENT = 1u << 18;

// Commit field mask
constexpr uint32_t MASK_CARR_FREQ = 1u << 0;
constexpr uint32_t MASK_CODE_RATE = 1u << 1;
constexpr uint32_t MASK_CORR = 1u << 2;
constexpr uint32_t MASK_INTERVAL = 1u << 3;
constexpr uint32_t MASK_INPUT_MODE = 1u << 4;
constexpr uint32_t MASK_LOOP_WORD0 = 1u << 5;
constexpr uint32_t MASK_SYNC = 1u << 13;
constexpr uint32_t MASK_SHAPE = 1u << 14;

// ST_INTERVAL and ST_SYNC fields
constexpr uint32_t ALIGN_CODE = 0;
constexpr uint32_t ALIGN_BIT = 1;
constexpr uint32_t ALIGN_SECONDARY = 2;
constexpr uint32_t SYNC_USE_DATA = 1u << 5;
inline uint32_t interval_word(uint32_t epochs, uint32_t align, uint32_t shift) {
  return epochs | (align << 8) | (shift << 12);
}

constexpr uint32_t RING_ENABLE = 1u << 0;
constexpr uint32_t RING_BUSY = 1u << 1;
constexpr uint32_t RING_ERROR = 1u << 2;

constexpr uint32_t CMP_ARM = 1u << 0;
constexpr uint32_t CMP_PERIODIC = 1u << 1;
constexpr uint32_t STB_ON_PPS = 1u << 2;

inline uint32_t cmd_word(int channel, int op) {
  return (static_cast<uint32_t>(channel) & 0x7F) | (static_cast<uint32_t>(op) << 8);
}

inline int status_state(uint32_t status) { return static_cast<int>(status & 0x7); }
inline int status_generation(uint32_t status) { return static_cast<int>((status >> 4) & 0x3); }
inline int status_result(uint32_t status) { return static_cast<int>((status >> 12) & 0x7); }

}  // namespace csl_tb
