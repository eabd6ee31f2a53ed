// Sizes, formats and shared types of the event buffer.
package vae_evb_pkg;

  import vae_pkg::*;

  // SIZE
  parameter int unsigned EVENTS_MAX = 32;
  parameter int unsigned RING_ROWS = 512;
  parameter int unsigned RING_ROW_W = 9;
  parameter int unsigned RING_SUBROWS = 4;
  parameter int unsigned RING_COLUMNS = 3;
  parameter int unsigned RING_MOD_WORDS = RING_SUBROWS * RING_COLUMNS;
  parameter int unsigned RING_MACRO_DEPTH = RING_ROWS * RING_SUBROWS;
  parameter int unsigned RING_ADDR_W = 11;
  parameter int unsigned RING_TAG_W = CROSS_W - RING_ROW_W;
  parameter int unsigned RING_TAG_WORD = RING_MOD_WORDS - 1;
  parameter int unsigned RING_STATUS_WORD = RING_MOD_WORDS - 2;
  parameter int unsigned CODE_BITS = CELLS * CODE_W;
  parameter int unsigned CODE_WORDS = (CODE_BITS + WORD_W - 1) / WORD_W;
  parameter int unsigned STORE_MACROS = 10;  // words of a store row
  parameter int unsigned STORE_RAMS = 2;
  parameter int unsigned STORE_RAM_WORDS = STORE_MACROS / STORE_RAMS;  // codewords of a macro row
  parameter int unsigned STORE_ROWS = 5;
  parameter int unsigned STORE_ROW_W = 3;
  parameter int unsigned PACKET_WORDS_MAX = 45;
  parameter int unsigned READ_BUFFER_WORDS = 20;

  // WIDTHS
  parameter int unsigned EVENT_W = 24;
  parameter int unsigned MISS_W = 8;
  parameter int unsigned EVB_SLOT_W = 5;
  parameter int unsigned OCCUPANCY_W = 6;
  parameter int unsigned LENGTH_W = 6;
  parameter int unsigned KEPT_W = 6;
  parameter int unsigned L1_LAT_W = 9;
  parameter int unsigned START_W = 10;
  parameter int unsigned BUSY_W = 6;
  parameter int unsigned RING_COUNT_W = 3;  // ring errors of one copy, 0 to 4
  parameter int unsigned STORE_COUNT_W = 4;  // store errors of one row, 0 to 10

  // LATENCY AND TRIGGER
  parameter int unsigned L1_LAT_MIN = 8;
  parameter int unsigned L1_LAT_MAX = 500;
  parameter int unsigned L1_LAT_RESET = 100;
  parameter int unsigned START_MAX = (1 << START_W) - 1;

  // copy schedule, cycles after the copy's first boundary P1
  parameter int unsigned T_RING_READ = 4;
  parameter int unsigned T_BX_READ = 8;
  parameter int unsigned T_RESULT = 10;
  parameter int unsigned T_STORE_WRITE = 20;

  // PACKET FORMAT
  parameter logic [7:0] EVENT_MARKER = 8'hEB;
  parameter int unsigned EVENT_HEADER_WORDS = 2;
  parameter int unsigned BITMAP_WORDS = 2;

  // event header word 1
  parameter int unsigned EH_BX_LSB = 20;
  parameter int unsigned EH_MISS_LSB = 12;
  parameter int unsigned EH_MASK_LSB = 9;
  parameter int unsigned EH_LENGTH_LSB = 3;
  parameter int unsigned EH_BX_BAD_BIT = 2;
  parameter int unsigned EH_RELOCK_BIT = 1;
  parameter int unsigned EH_BEFORE_START_BIT = 0;

  // subpacket header
  parameter int unsigned SH_MODULE_LSB = 30;
  parameter int unsigned SH_BX_LSB = 18;
  parameter int unsigned SH_KEPT_LSB = 12;
  parameter int unsigned SH_MODE_LSB = 10;

  typedef enum logic [1:0] {
    EVB_OFF = 2'd0,
    EVB_RAW = 2'd1,
    EVB_ZS  = 2'd2
  } evb_mode_e;

  // subpacket flags, bit 0 first
  typedef struct packed {
    logic dbe;
    logic stale;
    logic bx_mismatch;
    logic unlocked;
    logic no_frame;
  } evb_flags_t;

  typedef logic [CELLS-1:0][CODE_W-1:0] evb_codes_t;  // cell 0 at index 0
  typedef logic [CELLS-1:0][CODE_W-1:0] evb_thresholds_t;

  // one module's row content as written into the ring
  typedef struct packed {
    logic present;
    logic locked;
    bx_t frame_bx;
    evb_codes_t codes;
  } evb_row_t;

  // one module's checked row as handed from the ring to the copy
  typedef struct packed {
    evb_flags_t flags;
    bx_t frame_bx;
    evb_codes_t codes;
  } evb_result_t;

  // one accepted event on its way through the copy
  typedef struct packed {
    logic [EVENT_W-1:0] event_number;
    logic [MISS_W-1:0] miss;
    logic [EVB_SLOT_W-1:0] slot;
    crossing_t x;
    logic [L1_LAT_W-1:0] latency;
    logic [START_W-1:0] start_count;
    logic before_start;
  } evb_copy_t;

  typedef struct packed {
    logic [L1_LAT_W-1:0] l1_latency;
    logic [COUNT_W-1:0]  bcr_delay;
    logic [COUNT_W-1:0]  lock_count;
    logic [COUNT_W-1:0]  unlock_count;
    logic [BUSY_W-1:0]   busy_level;
  } evb_glob_cfg_t;

  typedef struct packed {
    evb_mode_e mode;
    logic [DELAY_W-1:0] delay;
  } evb_mod_cfg_t;

  // COUNTERS AND INTERRUPTS
  parameter int unsigned EVB_GLOB_COUNTERS = 10;
  parameter int unsigned ECTR_L1A = 0;
  parameter int unsigned ECTR_MISS = 1;
  parameter int unsigned ECTR_L1A_ERR = 2;
  parameter int unsigned ECTR_RING_CORR = 3;
  parameter int unsigned ECTR_RING_UNCORR = 4;
  parameter int unsigned ECTR_STORE_CORR = 5;
  parameter int unsigned ECTR_STORE_UNCORR = 6;
  parameter int unsigned ECTR_SEU = 7;
  parameter int unsigned ECTR_STROBE_ERR = 8;
  parameter int unsigned ECTR_RELOCK_CUT = 9;

  parameter int unsigned EVB_MOD_COUNTERS = 4;
  parameter int unsigned EMCTR_SEU = 0;
  parameter int unsigned EMCTR_CRC = 1;
  parameter int unsigned EMCTR_BX_MISMATCH = 2;
  parameter int unsigned EMCTR_LOCK_LOSS = 3;

  parameter int unsigned EIRQ_STROBE = 0;
  parameter int unsigned EIRQ_L1A_ERR = 1;
  parameter int unsigned EIRQ_MISS = 2;
  parameter int unsigned EIRQ_RING_UNCORR = 3;
  parameter int unsigned EIRQ_STORE_UNCORR = 4;
  parameter int unsigned EIRQ_SEU = 5;
  parameter int unsigned EIRQ_LOCK_LOSS = 8;
  parameter int unsigned EIRQ_CRC = 12;
  parameter int unsigned EIRQ_BX_MISMATCH = 16;

  parameter logic [WORD_W-1:0] EVB_ID = 32'h5641_4502;

endpackage
